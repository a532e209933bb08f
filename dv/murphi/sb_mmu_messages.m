-- CONSTANTS

const
  CTXS: 2;
  HANDLES: 2;
  PAGES: 4;
  OPS: 3;            -- micro-operations per job, JOB_END not counted
  TOTAL_OPS: 4;      -- micro-operations over both jobs
  WINDOW: 3;
  MAX_PEAK: 3;
  FAULTS: 2;         -- unit completions that may be other than clean
  ABORTS: 1;         -- host aborts
  MAX_REF: OPS + 1;

-- TYPES

type
  ctx_t: scalarset(CTXS);
  hnd_t: scalarset(HANDLES);
  page_t: scalarset(PAGES);
  pos_t: 0 .. OPS - 1;
  count_t: 0 .. OPS;
  pages_t: 0 .. PAGES;
  peak_t: 1 .. MAX_PEAK;
  unit_t: 0 .. 1;    -- 0 data DMA, 1 arithmetic
  ref_t: 0 .. MAX_REF;

  op_t: enum { OP_LOAD, OP_STORE, OP_MUL, OP_NTT, OP_FREE, OP_FENCE };

  -- A request to the memory manager waits in its own state, so the memory
  -- manager takes requests in any order. Replies are taken at once.
  entry_state_t: enum {
    E_WAIT,
    E_BIND_REQ,
    E_RUN,
    E_RETRY,
    E_RETIRE_REQ,
    E_RETIRED
  };

  outcome_t: enum { COMMIT, DISCARD };
  status_t: enum { ST_CLEAN, ST_RESIDUE, ST_UNCORRECTABLE, ST_ABORTED };
  unit_state_t: enum { U_IDLE, U_BOOKED, U_RUN };
  version_state_t: enum { V_WRITING, V_LIVE, V_RELEASING };
  phase_t: enum { J_IDLE, J_QUEUED, J_ACTIVE, J_CLOSE_REQ, J_RELEASE, J_DONE };
  fault_t: enum { F_NONE, F_QUOTA, F_RESIDUE, F_UNCORRECTABLE, F_ABORT };

  entry_t: record
    op: op_t;
    src: hnd_t;
    dst: hnd_t;
    state: entry_state_t;
    want: pos_t;             -- producer that program order reads
    bound: pos_t;            -- version bound at issue
    tries: 0 .. 2;
    outcome: outcome_t;
    peak: pages_t;           -- pages the job holds at this step in program order
  end;

  version_t: record
    state: version_state_t;
    ref: ref_t;
    pages: 0 .. 1;
    scratch: 0 .. 1;
  end;

  owner_t: record
    ctx: ctx_t;
    version: pos_t;
    scratch: boolean;
    committed: boolean;
  end;

  unit_rec_t: record
    state: unit_state_t;
    ctx: ctx_t;
    pos: pos_t;
  end;

  job_t: record
    phase: phase_t;
    peak: peak_t;
    reserve: pages_t;        -- reservation left
    count: count_t;
    ended: boolean;          -- JOB_END dispatched
    kill: boolean;
    fault: fault_t;
  end;

-- STATE

var
  job: array [ctx_t] of job_t;
  ent: array [ctx_t] of array [pos_t] of entry_t;
  ver: array [ctx_t] of array [pos_t] of version_t;
  cur: array [ctx_t] of array [hnd_t] of pos_t;
  inflight: array [ctx_t] of array [hnd_t] of pos_t;
  shadow: array [ctx_t] of array [hnd_t] of pos_t;   -- handle map in program order
  owner: array [page_t] of owner_t;
  unit: array [unit_t] of unit_rec_t;
  arrival: array [0 .. CTXS - 1] of ctx_t;
  arrivals: 0 .. CTXS;
  pool: pages_t;
  dispatched: 0 .. TOTAL_OPS;
  occupancy: 0 .. WINDOW;
  faults: 0 .. FAULTS;
  aborts: 0 .. ABORTS;

-- OPERATION CLASSES

function reads(op: op_t): boolean;
begin
  return op = OP_STORE | op = OP_MUL | op = OP_NTT;
end;

function writes(op: op_t): boolean;
begin
  return op = OP_LOAD | op = OP_MUL | op = OP_NTT | op = OP_FREE;
end;

function allocates(op: op_t): boolean;
begin
  return op = OP_LOAD | op = OP_MUL | op = OP_NTT;
end;

function need(op: op_t): pages_t;
begin
  if op = OP_NTT then
    return 2;
  elsif allocates(op) then
    return 1;
  else
    return 0;
  endif;
end;

function unit_of(op: op_t): unit_t;
begin
  if op = OP_LOAD | op = OP_STORE then
    return 0;
  else
    return 1;
  endif;
end;

-- PROGRAM ORDER

function live_handles(c: ctx_t): pages_t;
var n: pages_t;
begin
  n := 0;
  for h: hnd_t do
    if !isundefined(shadow[c][h]) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- HAZARDS

function retired(c: ctx_t; j: pos_t): boolean;
begin
  return ent[c][j].state = E_RETIRED;
end;

function blocked(c: ctx_t; i: pos_t): boolean;
begin
  for j: pos_t do
    if j < i then
      if !retired(c, j) then
        if ent[c][j].op = OP_FENCE | ent[c][i].op = OP_FENCE then
          return true;
        endif;
        if reads(ent[c][i].op) & writes(ent[c][j].op) then
          if ent[c][j].dst = ent[c][i].src then
            return true;
          endif;
        endif;
        if writes(ent[c][i].op) & writes(ent[c][j].op) then
          if ent[c][j].dst = ent[c][i].dst then
            return true;
          endif;
        endif;
        if writes(ent[c][i].op) & reads(ent[c][j].op) then
          if ent[c][j].src = ent[c][i].dst
             & (ent[c][j].state = E_WAIT | ent[c][j].state = E_BIND_REQ) then
            return true;
          endif;
        endif;
      endif;
    endif;
  endfor;
  return false;
end;

-- Pages are granted to the writers of one context in program order.
function older_writer_waiting(c: ctx_t; i: pos_t): boolean;
begin
  for j: pos_t do
    if j < i then
      if ent[c][j].state = E_WAIT then
        if allocates(ent[c][j].op) then
          return true;
        endif;
      endif;
    endif;
  endfor;
  return false;
end;

function oldest_unretired(c: ctx_t; i: pos_t): boolean;
begin
  for j: pos_t do
    if j < i then
      if !retired(c, j) then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

function in_flight(c: ctx_t): boolean;
begin
  for j: pos_t do
    if j < job[c].count then
      if ent[c][j].state = E_BIND_REQ | ent[c][j].state = E_RUN
         | ent[c][j].state = E_RETRY | ent[c][j].state = E_RETIRE_REQ then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function release_pending(c: ctx_t): boolean;
begin
  for v: pos_t do
    if v < job[c].count then
      if !isundefined(ver[c][v].state) then
        if ver[c][v].state = V_RELEASING then
          return true;
        endif;
      endif;
    endif;
  endfor;
  return false;
end;

function unit_busy_with(c: ctx_t): boolean;
begin
  for u: unit_t do
    if unit[u].state != U_IDLE then
      if unit[u].ctx = c then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function all_retired(c: ctx_t): boolean;
begin
  for i: pos_t do
    if i < job[c].count then
      if !retired(c, i) then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

function pages_owned(c: ctx_t): pages_t;
var n: pages_t;
begin
  n := 0;
  for p: page_t do
    if !isundefined(owner[p].ctx) then
      if owner[p].ctx = c then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function free_pages(): pages_t;
var n: pages_t;
begin
  n := 0;
  for p: page_t do
    if isundefined(owner[p].ctx) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- MEMORY MANAGER ACTIONS

procedure deref(c: ctx_t; v: pos_t);
begin
  assert ver[c][v].state = V_LIVE | ver[c][v].state = V_WRITING
    "reference dropped on a version that is not held";
  assert ver[c][v].ref > 0 "reference count underflow";
  ver[c][v].ref := ver[c][v].ref - 1;
  if ver[c][v].ref = 0 then
    ver[c][v].state := V_RELEASING;
  endif;
end;

procedure free_scratch(c: ctx_t; i: pos_t);
begin
  for p: page_t do
    if !isundefined(owner[p].ctx) then
      if owner[p].ctx = c & owner[p].version = i & owner[p].scratch then
        undefine owner[p];
      endif;
    endif;
  endfor;
  ver[c][i].scratch := 0;
  job[c].reserve := job[c].reserve + 1;
end;

procedure raise_fault(c: ctx_t; f: fault_t);
begin
  if !job[c].kill then
    job[c].kill := true;
    job[c].fault := f;
    for h: hnd_t do
      undefine shadow[c][h];
    endfor;
  endif;
end;

procedure retire_entry(c: ctx_t; i: pos_t);
begin
  undefine ent[c][i];
  ent[c][i].state := E_RETIRED;
  occupancy := occupancy - 1;
end;

-- START

startstate
begin
  for c: ctx_t do
    job[c].phase := J_IDLE;
    undefine job[c].peak;
    undefine job[c].reserve;
    job[c].count := 0;
    job[c].ended := false;
    job[c].kill := false;
    job[c].fault := F_NONE;
    for i: pos_t do
      undefine ent[c][i];
      undefine ver[c][i];
    endfor;
    for h: hnd_t do
      undefine cur[c][h];
      undefine inflight[c][h];
      undefine shadow[c][h];
    endfor;
  endfor;
  for p: page_t do
    undefine owner[p];
  endfor;
  for u: unit_t do
    unit[u].state := U_IDLE;
    undefine unit[u].ctx;
    undefine unit[u].pos;
  endfor;
  for k: 0 .. CTXS - 1 do
    undefine arrival[k];
  endfor;
  arrivals := 0;
  pool := PAGES;
  dispatched := 0;
  occupancy := 0;
  faults := 0;
  aborts := 0;
end;

-- ADMISSION

ruleset c: ctx_t; p: peak_t do
  rule "job begin"
    job[c].phase = J_IDLE
  ==>
  begin
    job[c].phase := J_QUEUED;
    job[c].peak := p;
    arrival[arrivals] := c;
    arrivals := arrivals + 1;
  end;
end;

rule "admit"
  arrivals > 0 & job[arrival[0]].peak <= pool
==>
var c: ctx_t;
begin
  c := arrival[0];
  pool := pool - job[c].peak;
  job[c].reserve := job[c].peak;
  job[c].phase := J_ACTIVE;
  for k: 0 .. CTXS - 2 do
    if isundefined(arrival[k + 1]) then
      undefine arrival[k];
    else
      arrival[k] := arrival[k + 1];
    endif;
  endfor;
  undefine arrival[CTXS - 1];
  arrivals := arrivals - 1;
end;

-- EXPANDER

procedure dispatch(c: ctx_t; op: op_t; src: hnd_t; dst: hnd_t);
var i: pos_t;
    held: pages_t;
begin
  i := job[c].count;
  ent[c][i].op := op;
  ent[c][i].state := E_WAIT;
  ent[c][i].tries := 0;
  held := live_handles(c);
  if reads(op) then
    ent[c][i].src := src;
    ent[c][i].want := shadow[c][src];
  endif;
  if writes(op) then
    ent[c][i].dst := dst;
  endif;
  if allocates(op) then
    ent[c][i].peak := held + need(op);
  endif;
  if allocates(op) then
    shadow[c][dst] := i;
  elsif op = OP_FREE then
    undefine shadow[c][dst];
  endif;
  job[c].count := i + 1;
  dispatched := dispatched + 1;
  occupancy := occupancy + 1;
end;

function can_dispatch(c: ctx_t): boolean;
begin
  return job[c].phase = J_ACTIVE & !job[c].kill & !job[c].ended
         & job[c].count < OPS & dispatched < TOTAL_OPS & occupancy < WINDOW;
end;

ruleset c: ctx_t; h: hnd_t do
  rule "dispatch LOAD"
    can_dispatch(c)
  ==>
  var none: hnd_t;
  begin
    undefine none;
    dispatch(c, OP_LOAD, none, h);
  end;

  rule "dispatch STORE"
    can_dispatch(c) & !isundefined(shadow[c][h])
  ==>
  var none: hnd_t;
  begin
    undefine none;
    dispatch(c, OP_STORE, h, none);
  end;

  rule "dispatch NTT in place"
    can_dispatch(c) & !isundefined(shadow[c][h])
  ==>
  begin
    dispatch(c, OP_NTT, h, h);
  end;

  rule "dispatch FREE"
    can_dispatch(c) & !isundefined(shadow[c][h])
  ==>
  var none: hnd_t;
  begin
    undefine none;
    dispatch(c, OP_FREE, none, h);
  end;
end;

ruleset c: ctx_t; s: hnd_t; d: hnd_t do
  rule "dispatch MUL"
    can_dispatch(c) & s != d & !isundefined(shadow[c][s])
  ==>
  begin
    dispatch(c, OP_MUL, s, d);
  end;
end;

ruleset c: ctx_t do
  rule "dispatch FENCE"
    can_dispatch(c) & job[c].count > 0
  ==>
  var none: hnd_t;
  begin
    undefine none;
    dispatch(c, OP_FENCE, none, none);
  end;

  rule "dispatch JOB_END"
    job[c].phase = J_ACTIVE & !job[c].kill & !job[c].ended
  ==>
  begin
    job[c].ended := true;
    for h: hnd_t do
      undefine shadow[c][h];
    endfor;
  end;
end;

-- SCOREBOARD ISSUE

ruleset c: ctx_t; i: pos_t do
  rule "issue"
    i < job[c].count & !job[c].kill
    & ent[c][i].state = E_WAIT
    & (allocates(ent[c][i].op) | ent[c][i].op = OP_STORE)
    & !blocked(c, i)
    & unit[unit_of(ent[c][i].op)].state = U_IDLE
    & (allocates(ent[c][i].op) -> !older_writer_waiting(c, i))
    & need(ent[c][i].op) <= job[c].reserve
  ==>
  var u: unit_t;
  begin
    u := unit_of(ent[c][i].op);
    unit[u].state := U_BOOKED;
    unit[u].ctx := c;
    unit[u].pos := i;
    job[c].reserve := job[c].reserve - need(ent[c][i].op);
    undefine ent[c][i].peak;
    ent[c][i].state := E_BIND_REQ;
  end;

  rule "issue FREE"
    i < job[c].count & !job[c].kill
    & ent[c][i].state = E_WAIT & ent[c][i].op = OP_FREE
    & !blocked(c, i)
  ==>
  begin
    ent[c][i].outcome := COMMIT;
    ent[c][i].state := E_RETIRE_REQ;
  end;

  rule "retire FENCE"
    i < job[c].count & !job[c].kill
    & ent[c][i].state = E_WAIT & ent[c][i].op = OP_FENCE
    & !blocked(c, i)
  ==>
  begin
    retire_entry(c, i);
  end;

  rule "quota fault"
    i < job[c].count & !job[c].kill
    & ent[c][i].state = E_WAIT & allocates(ent[c][i].op)
    & !older_writer_waiting(c, i)
    & need(ent[c][i].op) > job[c].reserve
    & oldest_unretired(c, i)
    & !release_pending(c)
  ==>
  begin
    assert ent[c][i].peak > job[c].peak "quota fault on a job within its declared peak";
    raise_fault(c, F_QUOTA);
  end;
end;

-- SCOREBOARD REPLIES AND COMPLETIONS

ruleset c: ctx_t; i: pos_t do
  rule "reissue"
    i < job[c].count & ent[c][i].state = E_RETRY & !job[c].kill
    & unit[unit_of(ent[c][i].op)].state = U_IDLE
  ==>
  var u: unit_t;
  begin
    u := unit_of(ent[c][i].op);
    -- The reissue runs on the versions bound at the first issue.
    if reads(ent[c][i].op) then
      assert ver[c][ent[c][i].bound].state = V_LIVE "reissue source no longer held";
      assert ent[c][i].bound = ent[c][i].want "reissue reads another version";
    endif;
    if allocates(ent[c][i].op) then
      assert ver[c][i].state = V_WRITING "reissue destination no longer held";
      assert inflight[c][ent[c][i].dst] = i "reissue writes another version";
    endif;
    unit[u].state := U_RUN;
    unit[u].ctx := c;
    unit[u].pos := i;
    ent[c][i].tries := 2;
    ent[c][i].state := E_RUN;
  end;

  rule "drop on kill"
    i < job[c].count & job[c].kill
    & (ent[c][i].state = E_WAIT | ent[c][i].state = E_RETRY)
  ==>
  begin
    if ent[c][i].state = E_WAIT then
      retire_entry(c, i);
    else
      ent[c][i].outcome := DISCARD;
      ent[c][i].state := E_RETIRE_REQ;
    endif;
  end;
end;

-- The completion is taken by the scoreboard in the step that sends it.
procedure complete(u: unit_t; s: status_t);
var c: ctx_t;
    i: pos_t;
begin
  c := unit[u].ctx;
  i := unit[u].pos;
  if ent[c][i].state != E_RUN then
    error "completion for an entry that is not running";
  endif;
  unit[u].state := U_IDLE;
  undefine unit[u].ctx;
  undefine unit[u].pos;
  if job[c].kill then
    ent[c][i].outcome := DISCARD;
    ent[c][i].state := E_RETIRE_REQ;
  else
    switch s
    case ST_CLEAN:
      ent[c][i].outcome := COMMIT;
      ent[c][i].state := E_RETIRE_REQ;
    case ST_RESIDUE:
      if ent[c][i].tries = 1 then
        ent[c][i].state := E_RETRY;
      else
        raise_fault(c, F_RESIDUE);
        ent[c][i].outcome := DISCARD;
        ent[c][i].state := E_RETIRE_REQ;
      endif;
    case ST_UNCORRECTABLE:
      raise_fault(c, F_UNCORRECTABLE);
      ent[c][i].outcome := DISCARD;
      ent[c][i].state := E_RETIRE_REQ;
    case ST_ABORTED:
      error "aborted completion from a context that is not killed";
    endswitch;
  endif;
end;

-- MEMORY MANAGER

-- The bind reply is taken by the scoreboard in the same step, so the issue
-- to the unit carries the bound versions.
procedure bind_reply(c: ctx_t; i: pos_t);
var u: unit_t;
begin
  u := unit_of(ent[c][i].op);
  if unit[u].state != U_BOOKED | unit[u].ctx != c | unit[u].pos != i then
    error "bind reply for an entry that holds no unit";
  endif;
  if job[c].kill then
    unit[u].state := U_IDLE;
    undefine unit[u].ctx;
    undefine unit[u].pos;
    ent[c][i].outcome := DISCARD;
    ent[c][i].state := E_RETIRE_REQ;
  else
    ent[c][i].tries := 1;
    unit[u].state := U_RUN;
    ent[c][i].state := E_RUN;
  endif;
end;

ruleset c: ctx_t; i: pos_t do
  rule "bind"
    i < job[c].count & ent[c][i].state = E_BIND_REQ
  ==>
  var v: pos_t;
      d: hnd_t;
  begin
    if reads(ent[c][i].op) then
      if isundefined(cur[c][ent[c][i].src]) then
        error "bind of an unmapped source";
      endif;
      v := cur[c][ent[c][i].src];
      assert v = ent[c][i].want "source bound to a version other than its producer";
      assert ver[c][v].state = V_LIVE "source bound before its producer retired clean";
      ver[c][v].ref := ver[c][v].ref + 1;
      ent[c][i].bound := v;
    endif;
    if allocates(ent[c][i].op) then
      d := ent[c][i].dst;
      if !isundefined(inflight[c][d]) then
        error "second version in flight on one handle";
      endif;
      inflight[c][d] := i;
      ver[c][i].state := V_WRITING;
      ver[c][i].ref := 1;
      ver[c][i].pages := 0;
      ver[c][i].scratch := 0;
    endif;
    bind_reply(c, i);
  end;

  rule "retire"
    i < job[c].count & ent[c][i].state = E_RETIRE_REQ
  ==>
  var d: hnd_t;
      old: pos_t;
  begin
    if ent[c][i].op = OP_FREE then
      d := ent[c][i].dst;
      if isundefined(cur[c][d]) then
        error "FREE of an unmapped handle";
      endif;
      old := cur[c][d];
      undefine cur[c][d];
      deref(c, old);
    else
      if reads(ent[c][i].op) then
        deref(c, ent[c][i].bound);
      endif;
      if allocates(ent[c][i].op) then
        d := ent[c][i].dst;
        if isundefined(inflight[c][d]) then
          error "retire of a writer with no version in flight";
        endif;
        if inflight[c][d] != i then
          error "retire of a writer whose version is not in flight";
        endif;
        undefine inflight[c][d];
        if ent[c][i].op = OP_NTT then
          free_scratch(c, i);
        endif;
        if ent[c][i].outcome = COMMIT then
          assert ver[c][i].pages = 1 "commit of a version with missing pages";
          ver[c][i].state := V_LIVE;
          for p: page_t do
            if !isundefined(owner[p].ctx) then
              if owner[p].ctx = c & owner[p].version = i & !owner[p].scratch then
                owner[p].committed := true;
              endif;
            endif;
          endfor;
          if !isundefined(cur[c][d]) then
            old := cur[c][d];
            cur[c][d] := i;
            deref(c, old);
          else
            cur[c][d] := i;
          endif;
        else
          deref(c, i);
        endif;
      endif;
    endif;
    retire_entry(c, i);
  end;

  rule "release version"
    i < job[c].count & !isundefined(ver[c][i].state)
    & ver[c][i].state = V_RELEASING
  ==>
  begin
    for p: page_t do
      if !isundefined(owner[p].ctx) then
        if owner[p].ctx = c & owner[p].version = i then
          assert !owner[p].scratch "scratch page left on a released version";
          undefine owner[p];
        endif;
      endif;
    endfor;
    undefine ver[c][i];
    job[c].reserve := job[c].reserve + 1;
  end;
end;

-- UNITS

ruleset u: unit_t; p: page_t do
  rule "allocate page"
    unit[u].state = U_RUN & !job[unit[u].ctx].kill
    & allocates(ent[unit[u].ctx][unit[u].pos].op)
    & (ver[unit[u].ctx][unit[u].pos].pages = 0
       | ent[unit[u].ctx][unit[u].pos].op = OP_NTT & ver[unit[u].ctx][unit[u].pos].scratch = 0)
    & isundefined(owner[p].ctx)
  ==>
  var c: ctx_t;
      i: pos_t;
  begin
    c := unit[u].ctx;
    i := unit[u].pos;
    if ver[c][i].state != V_WRITING then
      error "page allocated to a version that is not being written";
    endif;
    owner[p].ctx := c;
    owner[p].version := i;
    owner[p].committed := false;
    if ver[c][i].pages = 0 then
      owner[p].scratch := false;
      ver[c][i].pages := 1;
    else
      owner[p].scratch := true;
      ver[c][i].scratch := 1;
    endif;
  end;
end;

function unit_needs_page(u: unit_t): boolean;
var c: ctx_t;
    i: pos_t;
begin
  c := unit[u].ctx;
  i := unit[u].pos;
  if !allocates(ent[c][i].op) then
    return false;
  endif;
  return ver[c][i].pages = 0 | ent[c][i].op = OP_NTT & ver[c][i].scratch = 0;
end;

ruleset u: unit_t do
  rule "allocation stall"
    unit[u].state = U_RUN & !job[unit[u].ctx].kill & unit_needs_page(u) & free_pages() = 0
  ==>
  begin
    error "unit waits for a page inside its reservation";
  end;

  rule "abort"
    unit[u].state = U_RUN & job[unit[u].ctx].kill
  ==>
  begin
    complete(u, ST_ABORTED);
  end;
end;

ruleset u: unit_t; s: status_t do
  rule "finish"
    unit[u].state = U_RUN & !job[unit[u].ctx].kill & !unit_needs_page(u)
    & s != ST_ABORTED & (s = ST_CLEAN | faults < FAULTS & u = 1)
  ==>
  var c: ctx_t;
      i: pos_t;
  begin
    c := unit[u].ctx;
    i := unit[u].pos;
    if reads(ent[c][i].op) then
      assert ver[c][ent[c][i].bound].state = V_LIVE "source released while being read";
    endif;
    if s != ST_CLEAN then
      faults := faults + 1;
    endif;
    complete(u, s);
  end;
end;

-- FAULTS AND JOB END

ruleset c: ctx_t do
  -- An abort is only taken while the context has work in flight. It then
  -- never competes with a stuck state, so the deadlock check stays sound.
  rule "host abort"
    job[c].phase = J_ACTIVE & !job[c].kill & aborts < ABORTS & in_flight(c)
  ==>
  begin
    aborts := aborts + 1;
    raise_fault(c, F_ABORT);
  end;

  -- A killed context closes only when its last unit has reported, so an
  -- aborted micro-operation cannot pop a page after its pages were returned.
  rule "close"
    job[c].phase = J_ACTIVE & (job[c].ended | job[c].kill)
    & all_retired(c) & !unit_busy_with(c)
  ==>
  begin
    job[c].phase := J_CLOSE_REQ;
  end;

  rule "drop mappings"
    job[c].phase = J_CLOSE_REQ
  ==>
  var v: pos_t;
  begin
    for h: hnd_t do
      if !isundefined(inflight[c][h]) then
        error "job closed with a version in flight";
      endif;
      if !isundefined(cur[c][h]) then
        v := cur[c][h];
        undefine cur[c][h];
        deref(c, v);
      endif;
    endfor;
    job[c].phase := J_RELEASE;
  end;

  rule "completion record"
    job[c].phase = J_RELEASE & !release_pending(c)
  ==>
  begin
    assert pages_owned(c) = 0 "context closed with pages still owned";
    assert job[c].reserve = job[c].peak "reservation not returned in full";
    pool := pool + job[c].peak;
    job[c].phase := J_DONE;
    undefine job[c].peak;
    undefine job[c].reserve;
    undefine job[c].ended;
    undefine job[c].kill;
    job[c].count := 0;
    for i: pos_t do
      undefine ent[c][i];
      undefine ver[c][i];
    endfor;
    for h: hnd_t do
      undefine shadow[c][h];
    endfor;
  end;
end;

rule "all jobs complete"
  forall c: ctx_t do job[c].phase = J_DONE endforall
==>
begin
end;

-- PROPERTIES

function owned_by(c: ctx_t; v: pos_t; scratch: boolean): pages_t;
var n: pages_t;
begin
  n := 0;
  for p: page_t do
    if !isundefined(owner[p].ctx) then
      if owner[p].ctx = c & owner[p].version = v & owner[p].scratch = scratch then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function still_to_read(state: entry_state_t): boolean;
begin
  return state = E_WAIT | state = E_BIND_REQ
         | state = E_RUN | state = E_RETRY;
end;

invariant "page owned by a version that is not held"
  forall p: page_t do
    !isundefined(owner[p].ctx)
    -> (ver[owner[p].ctx][owner[p].version].state = V_WRITING
        | ver[owner[p].ctx][owner[p].version].state = V_LIVE
        | ver[owner[p].ctx][owner[p].version].state = V_RELEASING)
  endforall;

invariant "committed bit on a page that is not committed"
  forall p: page_t do
    !isundefined(owner[p].ctx)
    -> (owner[p].committed
        -> ver[owner[p].ctx][owner[p].version].state != V_WRITING & !owner[p].scratch)
  endforall;

invariant "pages outside the reservation"
  forall c: ctx_t do
    job[c].phase = J_ACTIVE | job[c].phase = J_CLOSE_REQ | job[c].phase = J_RELEASE
    -> pages_owned(c) + job[c].reserve <= job[c].peak
  endforall;

invariant "reservations not backed by free pages"
  free_pages() >= pool;

invariant "version page count and owner table disagree"
  forall c: ctx_t do
    forall v: pos_t do
      !isundefined(ver[c][v].state)
      -> ver[c][v].pages = owned_by(c, v, false) & ver[c][v].scratch = owned_by(c, v, true)
    endforall
  endforall;

-- A reader that has not retired still needs the version program order gives it.
invariant "version released before its last reader"
  forall c: ctx_t do
    forall i: pos_t do
      i < job[c].count & !job[c].kill
      -> (!isundefined(ent[c][i].state)
          -> (still_to_read(ent[c][i].state) & reads(ent[c][i].op)
              -> (isundefined(ver[c][ent[c][i].want].state)
                  -> !retired(c, ent[c][i].want))
                 & (!isundefined(ver[c][ent[c][i].want].state)
                  -> ver[c][ent[c][i].want].state != V_RELEASING)))
    endforall
  endforall;
