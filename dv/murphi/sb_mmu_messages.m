-- CONSTANTS

const
  CTXS: 2;
  HANDLES: 2;
  PAGES: 4;
  OPS: 3;            -- micro-operations per job, JOB_END not counted
  TOTAL_OPS: 3;      -- micro-operations over both jobs
  WINDOW: 2;
  MAX_PEAK: 3;
  FAULTS: 2;         -- unit completions that may be other than clean
  ABORTS: 1;         -- host aborts
  MAX_REF: OPS + 2;  -- latest and committed mappings, writer binding, readers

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
  queue_t: 0 .. TOTAL_OPS;

  op_t: enum { OP_LOAD, OP_STORE, OP_MUL, OP_NTT, OP_FREE, OP_FENCE };

  -- E_RETIRING: the scoreboard has sent the retire and the entry has left
  -- the window, but the memory manager has not applied it yet.
  entry_state_t: enum {
    E_WAIT,
    E_RUN,
    E_RETRY,
    E_RETIRING,
    E_RETIRED
  };

  outcome_t: enum { COMMIT, DISCARD };
  status_t: enum { ST_CLEAN, ST_RESIDUE, ST_UNCORRECTABLE, ST_ABORTED };
  unit_state_t: enum { U_IDLE, U_RUN };
  version_state_t: enum { V_WRITING, V_LIVE, V_DISCARDED };
  phase_t: enum { J_IDLE, J_QUEUED, J_ACTIVE, J_CLOSING, J_DONE };
  fault_t: enum { F_NONE, F_QUOTA, F_RESIDUE, F_UNCORRECTABLE, F_ABORT };

  entry_t: record
    op: op_t;
    src: hnd_t;
    dst: hnd_t;
    state: entry_state_t;
    want: pos_t;             -- producer that program order reads
    bound: pos_t;            -- source version bound at dispatch
    charged: boolean;
    tries: 0 .. 2;
    outcome: outcome_t;
    peak: pages_t;           -- pages the job holds at this step in program order
  end;

  version_t: record
    state: version_state_t;
    ref: ref_t;
    pages: 0 .. 1;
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

  retire_t: record
    ctx: ctx_t;
    pos: pos_t;
  end;

  job_t: record
    phase: phase_t;
    declared: peak_t;
    peak: pages_t;           -- reservation held
    used: pages_t;           -- charged, popped or not
    count: count_t;
    ended: boolean;          -- JOB_END dispatched
    kill: boolean;           -- as seen by the scoreboard and the units
    fault: fault_t;
  end;

-- STATE

var
  job: array [ctx_t] of job_t;
  ent: array [ctx_t] of array [pos_t] of entry_t;
  ver: array [ctx_t] of array [pos_t] of version_t;
  scratch_pages: array [ctx_t] of array [pos_t] of 0 .. 1;
  latest: array [ctx_t] of array [hnd_t] of pos_t;
  committed: array [ctx_t] of array [hnd_t] of pos_t;
  shadow: array [ctx_t] of array [hnd_t] of pos_t;   -- handle map in program order
  owner: array [page_t] of owner_t;
  unit: array [unit_t] of unit_rec_t;
  retire_queue: array [0 .. TOTAL_OPS - 1] of retire_t;
  retire_count: queue_t;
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

-- SCOREBOARD VIEW

-- An entry has retired for the scoreboard once its retire is sent.
function retired(c: ctx_t; j: pos_t): boolean;
begin
  return ent[c][j].state = E_RETIRING | ent[c][j].state = E_RETIRED;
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
      endif;
    endif;
  endfor;
  return false;
end;

-- Pages are charged to the writers of one context in program order.
function older_uncharged(c: ctx_t; i: pos_t): boolean;
begin
  for j: pos_t do
    if j < i then
      if !retired(c, j) then
        if allocates(ent[c][j].op) & !ent[c][j].charged then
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
      if ent[c][j].state = E_RUN | ent[c][j].state = E_RETRY
         | ent[c][j].state = E_RETIRING then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function all_left(c: ctx_t): boolean;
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

function all_applied(c: ctx_t): boolean;
begin
  for i: pos_t do
    if i < job[c].count then
      if ent[c][i].state != E_RETIRED then
        return false;
      endif;
    endif;
  endfor;
  return true;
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

-- No retire of the context waits at the memory manager, so nothing that
-- has retired can still lower its use.
function settled(c: ctx_t): boolean;
begin
  for k: 0 .. TOTAL_OPS - 1 do
    if !isundefined(retire_queue[k].ctx) then
      if retire_queue[k].ctx = c then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

-- The producer has left the window clean, whether or not the memory
-- manager has applied the commit yet.
function producer_clean(c: ctx_t; j: pos_t): boolean;
begin
  if isundefined(ver[c][j].state) then
    return false;
  endif;
  if ver[c][j].state = V_LIVE then
    return true;
  endif;
  return ent[c][j].state = E_RETIRING & ent[c][j].outcome = COMMIT;
end;

function holds_version(c: ctx_t; v: pos_t): boolean;
begin
  if isundefined(ver[c][v].state) then
    return false;
  endif;
  return ver[c][v].state = V_WRITING | ver[c][v].state = V_LIVE;
end;

-- PAGE COUNTS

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

function versions_of(c: ctx_t): count_t;
var n: count_t;
begin
  n := 0;
  for v: pos_t do
    if !isundefined(ver[c][v].state) | !isundefined(scratch_pages[c][v]) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- MEMORY MANAGER ACTIONS

-- A closing context hands back what it no longer uses at once.
procedure give_back(c: ctx_t; n: pages_t);
begin
  job[c].used := job[c].used - n;
  if job[c].phase = J_CLOSING then
    job[c].peak := job[c].peak - n;
    pool := pool + n;
  endif;
end;

procedure release(c: ctx_t; v: pos_t);
begin
  for p: page_t do
    if !isundefined(owner[p].ctx) then
      if owner[p].ctx = c & owner[p].version = v & !owner[p].scratch then
        undefine owner[p];
      endif;
    endif;
  endfor;
  give_back(c, ver[c][v].pages);
  undefine ver[c][v];
end;

procedure deref(c: ctx_t; v: pos_t);
begin
  if isundefined(ver[c][v].state) then
    error "reference dropped on a released version";
  endif;
  assert ver[c][v].ref > 0 "reference count underflow";
  ver[c][v].ref := ver[c][v].ref - 1;
  if ver[c][v].ref = 0 then
    release(c, v);
  endif;
end;

procedure push_retire(c: ctx_t; i: pos_t);
begin
  retire_queue[retire_count].ctx := c;
  retire_queue[retire_count].pos := i;
  retire_count := retire_count + 1;
end;

procedure pop_retire();
begin
  for k: 0 .. TOTAL_OPS - 2 do
    if isundefined(retire_queue[k + 1].ctx) then
      undefine retire_queue[k];
    else
      retire_queue[k] := retire_queue[k + 1];
    endif;
  endfor;
  undefine retire_queue[TOTAL_OPS - 1];
  retire_count := retire_count - 1;
end;

-- The memory manager unmaps every handle as soon as the context closes.
-- Retires still queued for it are applied afterwards, as discards.
procedure start_close(c: ctx_t);
var v: pos_t;
begin
  pool := pool + job[c].peak - job[c].used;
  job[c].peak := job[c].used;
  job[c].phase := J_CLOSING;
  for h: hnd_t do
    if !isundefined(latest[c][h]) then
      v := latest[c][h];
      undefine latest[c][h];
      deref(c, v);
    endif;
    if !isundefined(committed[c][h]) then
      v := committed[c][h];
      undefine committed[c][h];
      deref(c, v);
    endif;
  endfor;
end;

procedure raise_fault(c: ctx_t; f: fault_t);
begin
  if !job[c].kill then
    job[c].kill := true;
    job[c].fault := f;
    if job[c].phase = J_ACTIVE then
      start_close(c);
    endif;
    for h: hnd_t do
      undefine shadow[c][h];
    endfor;
  endif;
end;

-- An entry that holds nothing at the memory manager leaves without a retire
-- message.
procedure send_retire(c: ctx_t; i: pos_t; o: outcome_t);
var holds: boolean;
begin
  holds := ent[c][i].charged | !isundefined(ent[c][i].bound)
           | allocates(ent[c][i].op) & !isundefined(ver[c][i].state)
           | ent[c][i].op = OP_FREE & o = COMMIT;
  occupancy := occupancy - 1;
  if holds then
    ent[c][i].outcome := o;
    ent[c][i].state := E_RETIRING;
    push_retire(c, i);
  else
    undefine ent[c][i];
    ent[c][i].state := E_RETIRED;
  endif;
end;

-- START

startstate
begin
  for c: ctx_t do
    job[c].phase := J_IDLE;
    undefine job[c].declared;
    undefine job[c].peak;
    undefine job[c].used;
    job[c].count := 0;
    job[c].ended := false;
    job[c].kill := false;
    job[c].fault := F_NONE;
    for i: pos_t do
      undefine ent[c][i];
      undefine ver[c][i];
      undefine scratch_pages[c][i];
    endfor;
    for h: hnd_t do
      undefine latest[c][h];
      undefine committed[c][h];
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
  for k: 0 .. TOTAL_OPS - 1 do
    undefine retire_queue[k];
  endfor;
  retire_count := 0;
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
    job[c].declared := p;
    arrival[arrivals] := c;
    arrivals := arrivals + 1;
  end;
end;

rule "admit"
  arrivals > 0 & job[arrival[0]].declared <= pool
==>
var c: ctx_t;
begin
  c := arrival[0];
  pool := pool - job[c].declared;
  job[c].peak := job[c].declared;
  job[c].used := 0;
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

-- DISPATCH AND BIND

-- Binds go through one port in dispatch order, and each is applied before
-- the next is taken, so dispatch and bind are one step here. Sources take
-- the latest version of their handle, committed or not. A writer's new
-- version starts with two references (latest mapping and writer binding),
-- and the old latest version loses its mapping. FREE binds its handle to
-- no version.
procedure bind(c: ctx_t; i: pos_t);
var v: pos_t;
    d: hnd_t;
begin
  if reads(ent[c][i].op) then
    if isundefined(latest[c][ent[c][i].src]) then
      error "bind of an unmapped source";
    endif;
    v := latest[c][ent[c][i].src];
    assert v = ent[c][i].want "source bound to a version other than its producer";
    assert holds_version(c, v) "source bound to a version that is not held";
    ver[c][v].ref := ver[c][v].ref + 1;
    ent[c][i].bound := v;
  endif;
  if allocates(ent[c][i].op) then
    d := ent[c][i].dst;
    ver[c][i].state := V_WRITING;
    ver[c][i].ref := 2;
    ver[c][i].pages := 0;
    if ent[c][i].op = OP_NTT then
      scratch_pages[c][i] := 0;
    endif;
    if isundefined(latest[c][d]) then
      latest[c][d] := i;
    else
      v := latest[c][d];
      latest[c][d] := i;
      deref(c, v);
    endif;
  elsif ent[c][i].op = OP_FREE then
    d := ent[c][i].dst;
    if isundefined(latest[c][d]) then
      error "FREE of an unmapped handle";
    endif;
    v := latest[c][d];
    undefine latest[c][d];
    deref(c, v);
  endif;
end;

procedure dispatch(c: ctx_t; op: op_t; src: hnd_t; dst: hnd_t);
var i: pos_t;
    held: pages_t;
begin
  i := job[c].count;
  ent[c][i].op := op;
  ent[c][i].state := E_WAIT;
  ent[c][i].charged := false;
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
    shadow[c][dst] := i;
  elsif op = OP_FREE then
    undefine shadow[c][dst];
  endif;
  job[c].count := i + 1;
  dispatched := dispatched + 1;
  occupancy := occupancy + 1;
  bind(c, i);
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

-- SCOREBOARD

ruleset c: ctx_t; i: pos_t do
  rule "reserve"
    i < job[c].count & !job[c].kill
    & ent[c][i].state = E_WAIT & allocates(ent[c][i].op) & !ent[c][i].charged
    & !older_uncharged(c, i)
    & job[c].used + need(ent[c][i].op) <= job[c].peak
  ==>
  begin
    job[c].used := job[c].used + need(ent[c][i].op);
    ent[c][i].charged := true;
    undefine ent[c][i].peak;
  end;

  rule "quota fault"
    i < job[c].count & !job[c].kill
    & ent[c][i].state = E_WAIT & allocates(ent[c][i].op) & !ent[c][i].charged
    & !older_uncharged(c, i)
    & job[c].used + need(ent[c][i].op) > job[c].peak
    & oldest_unretired(c, i)
    & settled(c)
  ==>
  begin
    assert ent[c][i].peak > job[c].declared "quota fault on a job within its declared peak";
    raise_fault(c, F_QUOTA);
  end;

  rule "issue"
    i < job[c].count & !job[c].kill
    & ent[c][i].state = E_WAIT
    & (allocates(ent[c][i].op) | ent[c][i].op = OP_STORE)
    & (allocates(ent[c][i].op) -> ent[c][i].charged)
    & !blocked(c, i)
    & unit[unit_of(ent[c][i].op)].state = U_IDLE
  ==>
  var u: unit_t;
  begin
    if reads(ent[c][i].op) then
      assert producer_clean(c, ent[c][i].want) "source read before its producer retired clean";
      assert holds_version(c, ent[c][i].bound) "source released before it is read";
    endif;
    u := unit_of(ent[c][i].op);
    unit[u].state := U_RUN;
    unit[u].ctx := c;
    unit[u].pos := i;
    ent[c][i].tries := 1;
    ent[c][i].state := E_RUN;
  end;

  rule "retire FREE"
    i < job[c].count & !job[c].kill
    & ent[c][i].state = E_WAIT & ent[c][i].op = OP_FREE
    & !blocked(c, i)
  ==>
  begin
    send_retire(c, i, COMMIT);
  end;

  rule "retire FENCE"
    i < job[c].count & !job[c].kill
    & ent[c][i].state = E_WAIT & ent[c][i].op = OP_FENCE
    & !blocked(c, i)
  ==>
  begin
    send_retire(c, i, COMMIT);
  end;

  rule "reissue"
    i < job[c].count & ent[c][i].state = E_RETRY & !job[c].kill
    & unit[unit_of(ent[c][i].op)].state = U_IDLE
  ==>
  var u: unit_t;
  begin
    u := unit_of(ent[c][i].op);
    if reads(ent[c][i].op) then
      assert ent[c][i].bound = ent[c][i].want "reissue reads another version";
      assert holds_version(c, ent[c][i].bound) "reissue source no longer held";
    endif;
    if allocates(ent[c][i].op) then
      assert ver[c][i].state = V_WRITING "reissue destination no longer held";
      assert ver[c][i].pages = 1 "reissue lost its destination page";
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
    send_retire(c, i, DISCARD);
  end;
end;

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
    send_retire(c, i, DISCARD);
  else
    switch s
    case ST_CLEAN:
      send_retire(c, i, COMMIT);
    case ST_RESIDUE:
      if ent[c][i].tries = 1 then
        ent[c][i].state := E_RETRY;
      else
        raise_fault(c, F_RESIDUE);
        send_retire(c, i, DISCARD);
      endif;
    case ST_UNCORRECTABLE:
      raise_fault(c, F_UNCORRECTABLE);
      send_retire(c, i, DISCARD);
    case ST_ABORTED:
      error "aborted completion from a context that is not killed";
    endswitch;
  endif;
end;

-- RETIRE AT THE MEMORY MANAGER

-- Retires are applied in the order the scoreboard sent them. A commit of a
-- closing context is applied as a discard.
rule "apply retire"
  retire_count > 0
==>
var c: ctx_t;
    i: pos_t;
    d: hnd_t;
    v: pos_t;
    commit: boolean;
    popped: pages_t;
begin
  c := retire_queue[0].ctx;
  i := retire_queue[0].pos;
  pop_retire();
  if ent[c][i].state != E_RETIRING then
    error "retire for an entry that has not left the window";
  endif;
  commit := ent[c][i].outcome = COMMIT & job[c].phase != J_CLOSING;
  popped := 0;
  if allocates(ent[c][i].op) & !isundefined(ver[c][i].state) then
    popped := ver[c][i].pages;
  endif;

  if !isundefined(ent[c][i].bound) then
    deref(c, ent[c][i].bound);
  endif;

  if ent[c][i].op = OP_FREE then
    if commit then
      d := ent[c][i].dst;
      if isundefined(committed[c][d]) then
        error "FREE of a handle with no committed version";
      endif;
      v := committed[c][d];
      undefine committed[c][d];
      deref(c, v);
    endif;
  elsif allocates(ent[c][i].op) & !isundefined(ver[c][i].state) then
    d := ent[c][i].dst;
    if commit then
      assert ver[c][i].pages = 1 "commit of a version with missing pages";
      ver[c][i].state := V_LIVE;
      for p: page_t do
        if !isundefined(owner[p].ctx) then
          if owner[p].ctx = c & owner[p].version = i & !owner[p].scratch then
            owner[p].committed := true;
          endif;
        endif;
      endfor;
      if isundefined(committed[c][d]) then
        committed[c][d] := i;
      else
        v := committed[c][d];
        assert v < i "commits of one handle out of program order";
        committed[c][d] := i;
        deref(c, v);
      endif;
    else
      ver[c][i].state := V_DISCARDED;
      deref(c, i);
    endif;
  endif;

  -- The scratch page goes back with the retire, and so does any charge
  -- for a destination page that was never popped.
  if ent[c][i].op = OP_NTT & !isundefined(scratch_pages[c][i]) then
    for p: page_t do
      if !isundefined(owner[p].ctx) then
        if owner[p].ctx = c & owner[p].version = i & owner[p].scratch then
          undefine owner[p];
        endif;
      endif;
    endfor;
    undefine scratch_pages[c][i];
  endif;
  if ent[c][i].charged then
    give_back(c, need(ent[c][i].op) - popped);
  endif;

  undefine ent[c][i];
  ent[c][i].state := E_RETIRED;
end;

-- UNITS

function dst_missing(c: ctx_t; i: pos_t): boolean;
begin
  return ver[c][i].pages = 0;
end;

function scratch_missing(c: ctx_t; i: pos_t): boolean;
begin
  return ent[c][i].op = OP_NTT & scratch_pages[c][i] = 0;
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
  return dst_missing(c, i) | scratch_missing(c, i);
end;

-- A unit may still pop a page between the kill and its abort.
ruleset u: unit_t; p: page_t do
  rule "allocate page"
    unit[u].state = U_RUN & unit_needs_page(u) & isundefined(owner[p].ctx)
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
    if dst_missing(c, i) then
      owner[p].scratch := false;
      ver[c][i].pages := 1;
    else
      owner[p].scratch := true;
      scratch_pages[c][i] := 1;
    endif;
  end;
end;

ruleset u: unit_t do
  rule "allocation stall"
    unit[u].state = U_RUN & unit_needs_page(u) & free_pages() = 0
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
      assert holds_version(c, ent[c][i].bound) "source released while being read";
    endif;
    if s != ST_CLEAN then
      faults := faults + 1;
    endif;
    complete(u, s);
  end;
end;

-- FAULTS, CLOSE AND COMPLETION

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

  -- JOB_END retires once every older entry has left the window. The
  -- memory manager may still hold their retires.
  rule "job release"
    job[c].phase = J_ACTIVE & job[c].ended & !job[c].kill & all_left(c)
  ==>
  begin
    start_close(c);
  end;

  rule "completion record"
    job[c].phase = J_CLOSING & all_applied(c)
    & !unit_busy_with(c) & versions_of(c) = 0
    & job[c].used = 0 & job[c].peak = 0
  ==>
  begin
    assert pages_owned(c) = 0 "context closed with pages still owned";
    job[c].phase := J_DONE;
    undefine job[c].declared;
    undefine job[c].peak;
    undefine job[c].used;
    undefine job[c].ended;
    undefine job[c].kill;
    job[c].count := 0;
    for i: pos_t do
      undefine ent[c][i];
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

-- References a version should have: its mappings, its writer's binding
-- until the retire is applied, and the bindings of readers.
function holders(c: ctx_t; v: pos_t): ref_t;
var n: ref_t;
begin
  n := 0;
  for h: hnd_t do
    if !isundefined(latest[c][h]) then
      if latest[c][h] = v then
        n := n + 1;
      endif;
    endif;
    if !isundefined(committed[c][h]) then
      if committed[c][h] = v then
        n := n + 1;
      endif;
    endif;
  endfor;
  if !isundefined(ent[c][v].state) then
    if ent[c][v].state != E_RETIRED then
      n := n + 1;
    endif;
  endif;
  for j: pos_t do
    if !isundefined(ent[c][j].bound) then
      if ent[c][j].bound = v then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function reserved(): pages_t;
var n: pages_t;
begin
  n := 0;
  for c: ctx_t do
    if job[c].phase = J_ACTIVE | job[c].phase = J_CLOSING then
      n := n + job[c].peak;
    endif;
  endfor;
  return n;
end;

invariant "page owned by a version that is not held"
  forall p: page_t do
    !isundefined(owner[p].ctx)
    -> (owner[p].scratch -> !isundefined(scratch_pages[owner[p].ctx][owner[p].version]))
       & (!owner[p].scratch -> !isundefined(ver[owner[p].ctx][owner[p].version].state))
  endforall;

invariant "committed bit on a page that is not committed"
  forall p: page_t do
    !isundefined(owner[p].ctx)
    -> (owner[p].committed
        -> !owner[p].scratch & ver[owner[p].ctx][owner[p].version].state != V_WRITING
           & ver[owner[p].ctx][owner[p].version].state != V_DISCARDED)
  endforall;

invariant "version page count and owner table disagree"
  forall c: ctx_t do
    forall v: pos_t do
      (!isundefined(ver[c][v].state) -> ver[c][v].pages = owned_by(c, v, false))
      & (!isundefined(scratch_pages[c][v]) -> scratch_pages[c][v] = owned_by(c, v, true))
    endforall
  endforall;

invariant "pages outside the reservation"
  forall c: ctx_t do
    job[c].phase = J_ACTIVE | job[c].phase = J_CLOSING
    -> pages_owned(c) <= job[c].used & job[c].used <= job[c].peak
  endforall;

invariant "reservations not conserved"
  pool + reserved() = PAGES & free_pages() >= pool;

invariant "reference count and holders disagree"
  forall c: ctx_t do
    forall v: pos_t do
      !isundefined(ver[c][v].state)
      -> ver[c][v].ref = holders(c, v)
    endforall
  endforall;

-- A reader that has not retired still needs the version program order
-- gives it.
invariant "version released before its last reader"
  forall c: ctx_t do
    forall i: pos_t do
      i < job[c].count & !job[c].kill
      -> (!isundefined(ent[c][i].state)
          -> ((ent[c][i].state = E_WAIT | ent[c][i].state = E_RUN
               | ent[c][i].state = E_RETRY)
              & reads(ent[c][i].op)
              -> holds_version(c, ent[c][i].want)))
    endforall
  endforall;
