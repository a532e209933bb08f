-- CONSTANTS

const
  CTXS: 2;
  PAGES: 3;
  VERSIONS: 2;
  OPS: 3;            -- micro-operations per job, JOB_END not counted
  TOTAL_OPS: 3;      -- micro-operations over both jobs
  WINDOW: 2;
  MAX_PEAK: 2;
  FAULTS: 2;
  ABORTS: 1;
  MAX_REF: 4;

-- TYPES

type
  ctx_t: scalarset(CTXS);
  page_t: scalarset(PAGES);
  vid_t: scalarset(VERSIONS);
  pos_t: 0 .. OPS - 1;
  count_t: 0 .. OPS;
  pages_t: 0 .. PAGES;
  vcount_t: 0 .. VERSIONS;
  peak_t: 1 .. MAX_PEAK;
  unit_t: 0 .. 1;    -- 0 data DMA, 1 NTT
  ref_t: 0 .. MAX_REF;
  delta_t: -2 .. 2;

  -- One handle per context, and NTT is in place. The last three values are
  -- expander inputs of a cycle, not micro-operations.
  op_t: enum { OP_LOAD, OP_STORE, OP_NTT, OP_FREE, OP_FENCE, OP_NONE, OP_END, OP_ABORT };

  entry_state_t: enum {
    E_PORT,            -- in the bind port
    E_BIND,            -- BIND in the table pipeline
    E_WAIT,
    E_RUN,
    E_RETRY,
    E_DONE,            -- waiting for the retire port
    E_RETIRING,        -- left the window, RETIRE not yet written
    E_RETIRED
  };

  table_op_t: enum { T_BIND, T_RETIRE, T_SWEEP };
  status_t: enum { ST_RUN, ST_CLEAN, ST_RESIDUE, ST_UNCORRECTABLE, ST_ABORTED };
  result_t: enum { R_CLEAN, R_RESIDUE, R_UNCORRECTABLE };
  unit_state_t: enum { U_IDLE, U_RUN, U_REPORT };
  phase_t: enum { J_IDLE, J_QUEUED, J_ACTIVE, J_CLOSING, J_DONE };

  entry_t: record
    op: op_t;
    state: entry_state_t;
    want: pos_t;       -- producer that program order reads
    src: vid_t;        -- source version bound at dispatch
    dst: vid_t;        -- version being written
    charged: boolean;
    tries: 0 .. 2;
    commit: boolean;
    peak: pages_t;
  end;

  version_t: record
    ctx: ctx_t;
    tag: pos_t;        -- producer position
    ref: ref_t;
    page: page_t;
    committed: boolean;
  end;

  owner_t: record
    ctx: ctx_t;
    version: vid_t;
    committed: boolean;
  end;

  -- Table pipeline register. The counts are the values read in T1. For a
  -- BIND and a SWEEP, old is the latest version. For a RETIRE it is the
  -- committed one, other is the source and new the version written.
  stage_t: record
    kind: table_op_t;
    ctx: ctx_t;
    pos: pos_t;
    closing: boolean;
    old: vid_t;
    old_ref: ref_t;
    other: vid_t;
    other_ref: ref_t;
    new: vid_t;
    new_ref: ref_t;
  end;

  retire_t: record
    ctx: ctx_t;
    pos: pos_t;
  end;

  unit_rec_t: record
    state: unit_state_t;
    ctx: ctx_t;
    pos: pos_t;
    status: status_t;
  end;

  job_t: record
    phase: phase_t;
    declared: peak_t;
    peak: pages_t;     -- reservation held
    used: pages_t;     -- charged, popped or not
    count: count_t;
    ended: boolean;
    kill: boolean;
    sweep: 0 .. 2;     -- 1 SWEEP in the table, 2 SWEEP written
    shadow: pos_t;     -- handle producer in program order
  end;

-- STATE

var
  job: array [ctx_t] of job_t;
  ent: array [ctx_t] of array [pos_t] of entry_t;
  latest: array [ctx_t] of vid_t;
  committed: array [ctx_t] of vid_t;
  ver: array [vid_t] of version_t;
  owner: array [page_t] of owner_t;
  free_list: array [0 .. PAGES - 1] of page_t;
  free_count: pages_t;
  vid_list: array [0 .. VERSIONS - 1] of vid_t;
  vid_count: vcount_t;
  release_list: array [0 .. VERSIONS - 1] of vid_t;
  release_count: vcount_t;
  retire_reg: retire_t;                   -- retire sent in the last cycle
  t1: stage_t;
  t2: stage_t;
  unit: array [unit_t] of unit_rec_t;
  result: array [unit_t] of result_t;     -- unit outputs for the next cycle
  arrival: array [0 .. CTXS - 1] of ctx_t;
  arrivals: 0 .. CTXS;
  pool: pages_t;
  dispatched: 0 .. TOTAL_OPS;
  faults: 0 .. FAULTS;
  aborts: 0 .. ABORTS;
  resting: boolean;

-- OPERATION CLASSES

function reads(op: op_t): boolean;
begin
  return op = OP_STORE | op = OP_NTT;
end;

function writes(op: op_t): boolean;
begin
  return op = OP_LOAD | op = OP_NTT | op = OP_FREE;
end;

function allocates(op: op_t): boolean;
begin
  return op = OP_LOAD | op = OP_NTT;
end;

function unit_of(op: op_t): unit_t;
begin
  if op = OP_NTT then
    return 1;
  else
    return 0;
  endif;
end;

-- FIFOS

procedure push_page(p: page_t);
begin
  free_list[free_count] := p;
  free_count := free_count + 1;
end;

procedure pop_page();
begin
  for k: 0 .. PAGES - 2 do
    if isundefined(free_list[k + 1]) then
      undefine free_list[k];
    else
      free_list[k] := free_list[k + 1];
    endif;
  endfor;
  undefine free_list[PAGES - 1];
  free_count := free_count - 1;
end;

procedure push_vid(v: vid_t);
begin
  vid_list[vid_count] := v;
  vid_count := vid_count + 1;
end;

procedure pop_vid();
begin
  for k: 0 .. VERSIONS - 2 do
    if isundefined(vid_list[k + 1]) then
      undefine vid_list[k];
    else
      vid_list[k] := vid_list[k + 1];
    endif;
  endfor;
  undefine vid_list[VERSIONS - 1];
  vid_count := vid_count - 1;
end;

procedure push_release(v: vid_t);
begin
  release_list[release_count] := v;
  release_count := release_count + 1;
end;

procedure pop_release();
begin
  for k: 0 .. VERSIONS - 2 do
    if isundefined(release_list[k + 1]) then
      undefine release_list[k];
    else
      release_list[k] := release_list[k + 1];
    endif;
  endfor;
  undefine release_list[VERSIONS - 1];
  release_count := release_count - 1;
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
        if (reads(ent[c][i].op) | writes(ent[c][i].op)) & writes(ent[c][j].op) then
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

function in_flight(c: ctx_t): boolean;
begin
  for i: pos_t do
    if i < job[c].count then
      if ent[c][i].state != E_WAIT & ent[c][i].state != E_RETIRED then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function window_count(): 0 .. CTXS * OPS;
var n: 0 .. CTXS * OPS;
begin
  n := 0;
  for c: ctx_t do
    for i: pos_t do
      if i < job[c].count then
        if !retired(c, i) then
          n := n + 1;
        endif;
      endif;
    endfor;
  endfor;
  return n;
end;

function port_holds(): boolean;
begin
  for c: ctx_t do
    for i: pos_t do
      if i < job[c].count then
        if ent[c][i].state = E_PORT then
          return true;
        endif;
      endif;
    endfor;
  endfor;
  return false;
end;

function table_holds(c: ctx_t): boolean;
begin
  return !isundefined(t1.kind) & t1.ctx = c | !isundefined(t2.kind) & t2.ctx = c;
end;

function release_holds(c: ctx_t): boolean;
begin
  for k: 0 .. VERSIONS - 1 do
    if !isundefined(release_list[k]) then
      if ver[release_list[k]].ctx = c then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

-- Nothing that has retired can still lower the context's use.
function settled(c: ctx_t): boolean;
begin
  if !isundefined(retire_reg.ctx) then
    if retire_reg.ctx = c then
      return false;
    endif;
  endif;
  return !table_holds(c) & !release_holds(c);
end;

function versions_of(c: ctx_t): vcount_t;
var n: vcount_t;
begin
  n := 0;
  for v: vid_t do
    if !isundefined(ver[v].ctx) then
      if ver[v].ctx = c then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function unit_holds(c: ctx_t): boolean;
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

function unit_needs_page(u: unit_t): boolean;
var c: ctx_t;
    i: pos_t;
begin
  if unit[u].state != U_RUN then
    return false;
  endif;
  c := unit[u].ctx;
  i := unit[u].pos;
  if !allocates(ent[c][i].op) then
    return false;
  endif;
  return isundefined(ver[ent[c][i].dst].page);
end;

-- The producer has left the window clean, whether or not its RETIRE has
-- been written.
function producer_clean(c: ctx_t; v: vid_t): boolean;
var j: pos_t;
begin
  if ver[v].committed then
    return true;
  endif;
  j := ver[v].tag;
  return ent[c][j].state = E_RETIRING & ent[c][j].commit;
end;

function holds_source(c: ctx_t; i: pos_t): boolean;
var v: vid_t;
begin
  v := ent[c][i].src;
  if isundefined(ver[v].ctx) then
    return false;
  endif;
  return ver[v].ctx = c & ver[v].tag = ent[c][i].want & ver[v].ref > 0;
end;

-- RESERVATION COUNTERS

-- A closing context hands back what it no longer uses at once.
procedure give_back(c: ctx_t; n: pages_t);
begin
  job[c].used := job[c].used - n;
  if job[c].phase = J_CLOSING then
    job[c].peak := job[c].peak - n;
    pool := pool + n;
  endif;
end;

procedure start_close(c: ctx_t);
begin
  pool := pool + job[c].peak - job[c].used;
  job[c].peak := job[c].used;
  job[c].phase := J_CLOSING;
  job[c].sweep := 0;
end;

-- TABLE PIPELINE

procedure read_count(v: vid_t; var id: vid_t; var count: ref_t);
begin
  id := v;
  count := ver[v].ref;
end;

procedure read_stage(var t2: stage_t);
var c: ctx_t;
    i: pos_t;
begin
  undefine t2;
  if isundefined(t1.kind) then
    return;
  endif;
  c := t1.ctx;
  t2.kind := t1.kind;
  t2.ctx := c;
  t2.closing := job[c].phase = J_CLOSING;
  if t1.kind != T_SWEEP then
    i := t1.pos;
    t2.pos := i;
  endif;

  switch t1.kind
  case T_BIND:
    if t2.closing then
      return;
    endif;
    if !isundefined(latest[c]) then
      read_count(latest[c], t2.old, t2.old_ref);
    endif;
    if allocates(ent[c][i].op) then
      if vid_count = 0 then
        error "version list empty at bind";
      endif;
      t2.new := vid_list[0];
      pop_vid();
    endif;
  case T_RETIRE:
    if !isundefined(committed[c]) then
      read_count(committed[c], t2.old, t2.old_ref);
    endif;
    if !isundefined(ent[c][i].src) then
      read_count(ent[c][i].src, t2.other, t2.other_ref);
    endif;
    if !isundefined(ent[c][i].dst) then
      read_count(ent[c][i].dst, t2.new, t2.new_ref);
    endif;
  case T_SWEEP:
    if !isundefined(latest[c]) then
      read_count(latest[c], t2.old, t2.old_ref);
    endif;
    if !isundefined(committed[c]) then
      read_count(committed[c], t2.other, t2.other_ref);
    endif;
  endswitch;
end;

procedure write_count(v: vid_t; base: ref_t; delta: delta_t);
begin
  if base + delta < 0 then
    error "reference count underflow";
  endif;
  ver[v].ref := base + delta;
  if base + delta = 0 then
    push_release(v);
  endif;
end;

-- Each count is written once, with the sum of its deltas and the value
-- read in T1.
procedure write_counts(d_old: delta_t; d_other: delta_t; d_new: delta_t);
var a: delta_t;
    b: delta_t;
begin
  a := d_old;
  b := d_other;
  if !isundefined(t2.old) & !isundefined(t2.other) then
    if t2.old = t2.other then
      a := a + b;
      b := 0;
    endif;
  endif;
  if a != 0 then
    write_count(t2.old, t2.old_ref, a);
  endif;
  if b != 0 then
    write_count(t2.other, t2.other_ref, b);
  endif;
  if d_new != 0 then
    write_count(t2.new, t2.new_ref, d_new);
  endif;
end;

procedure write_stage();
var c: ctx_t;
    i: pos_t;
    d_old: delta_t;
    d_other: delta_t;
    d_new: delta_t;
    commit: boolean;
begin
  if isundefined(t2.kind) then
    return;
  endif;
  c := t2.ctx;
  d_old := 0;
  d_other := 0;
  d_new := 0;

  switch t2.kind
  case T_BIND:
    i := t2.pos;
    if !t2.closing then
      if reads(ent[c][i].op) then
        if isundefined(t2.old) then
          error "bind of an unmapped handle";
        endif;
        if ver[t2.old].tag != ent[c][i].want | ver[t2.old].ctx != c then
          error "source bound to a version other than its producer";
        endif;
        ent[c][i].src := t2.old;
        d_old := d_old + 1;
      endif;
      if allocates(ent[c][i].op) then
        if !isundefined(ver[t2.new].ctx) then
          error "version number handed out twice";
        endif;
        ver[t2.new].ctx := c;
        ver[t2.new].tag := i;
        ver[t2.new].ref := 2;
        ver[t2.new].committed := false;
        latest[c] := t2.new;
        ent[c][i].dst := t2.new;
        if !isundefined(t2.old) then
          d_old := d_old - 1;
        endif;
      elsif ent[c][i].op = OP_FREE then
        if isundefined(t2.old) then
          error "FREE of an unmapped handle";
        endif;
        undefine latest[c];
        d_old := d_old - 1;
      endif;
      write_counts(d_old, 0, 0);
    endif;
    ent[c][i].state := E_WAIT;

  case T_RETIRE:
    i := t2.pos;
    commit := ent[c][i].commit & !t2.closing;
    if !isundefined(t2.other) then
      d_other := -1;
    endif;
    if ent[c][i].op = OP_FREE then
      if commit then
        if isundefined(t2.old) then
          error "FREE of a handle with no committed version";
        endif;
        undefine committed[c];
        d_old := -1;
      endif;
    elsif !isundefined(t2.new) then
      if commit then
        if isundefined(ver[t2.new].page) then
          error "commit of a version without its page";
        endif;
        ver[t2.new].committed := true;
        owner[ver[t2.new].page].committed := true;
        committed[c] := t2.new;
        if !isundefined(t2.old) then
          assert ver[t2.old].tag < i "commits of one handle out of program order";
          d_old := -1;
        endif;
      else
        d_new := -1;
      endif;
    endif;
    if ent[c][i].charged & !isundefined(t2.new) then
      if isundefined(ver[t2.new].page) then
        give_back(c, 1);
      endif;
    endif;
    write_counts(d_old, d_other, d_new);
    undefine ent[c][i];
    ent[c][i].state := E_RETIRED;

  case T_SWEEP:
    if !isundefined(t2.old) then
      d_old := -1;
    endif;
    if !isundefined(t2.other) then
      d_other := -1;
    endif;
    undefine latest[c];
    undefine committed[c];
    write_counts(d_old, d_other, 0);
    job[c].sweep := 2;
  endswitch;
end;

-- RELEASE ENGINE

procedure release_step();
var v: vid_t;
    c: ctx_t;
begin
  if release_count = 0 then
    return;
  endif;
  v := release_list[0];
  pop_release();
  c := ver[v].ctx;
  if !isundefined(ver[v].page) then
    undefine owner[ver[v].page];
    push_page(ver[v].page);
    give_back(c, 1);
  endif;
  undefine ver[v];
  push_vid(v);
end;

-- UNITS

procedure unit_step(u: unit_t; s: status_t; killed: boolean);
var c: ctx_t;
    i: pos_t;
begin
  c := unit[u].ctx;
  i := unit[u].pos;
  if killed then
    unit[u].status := ST_ABORTED;
    unit[u].state := U_REPORT;
    return;
  endif;
  if reads(ent[c][i].op) then
    if !holds_source(c, i) then
      error "source released while being read";
    endif;
  endif;
  if unit_needs_page(u) then
    return;
  endif;
  if s != ST_RUN then
    unit[u].status := s;
    unit[u].state := U_REPORT;
  endif;
end;

-- The free list has one pop port. A unit that loses it tries again next cycle.
procedure allocate(u: unit_t);
var c: ctx_t;
    i: pos_t;
    p: page_t;
    v: vid_t;
begin
  if free_count = 0 then
    error "unit waits for a page inside its reservation";
  endif;
  c := unit[u].ctx;
  i := unit[u].pos;
  v := ent[c][i].dst;
  p := free_list[0];
  pop_page();
  if !isundefined(owner[p].ctx) then
    error "page on the free list has an owner";
  endif;
  owner[p].ctx := c;
  owner[p].version := v;
  owner[p].committed := false;
  ver[v].page := p;
end;

-- COMPLETION

procedure take_completion(u: unit_t);
var c: ctx_t;
    i: pos_t;
    s: status_t;
begin
  c := unit[u].ctx;
  i := unit[u].pos;
  s := unit[u].status;
  if ent[c][i].state != E_RUN then
    error "completion for an entry that is not running";
  endif;
  unit[u].state := U_IDLE;
  undefine unit[u].ctx;
  undefine unit[u].pos;
  undefine unit[u].status;
  if job[c].kill then
    ent[c][i].commit := false;
    ent[c][i].state := E_DONE;
    return;
  endif;
  switch s
  case ST_CLEAN:
    ent[c][i].commit := true;
    ent[c][i].state := E_DONE;
  case ST_RESIDUE:
    if ent[c][i].tries = 1 then
      ent[c][i].state := E_RETRY;
    else
      job[c].kill := true;
      ent[c][i].commit := false;
      ent[c][i].state := E_DONE;
    endif;
  case ST_UNCORRECTABLE:
    job[c].kill := true;
    ent[c][i].commit := false;
    ent[c][i].state := E_DONE;
  else
    error "aborted completion from a context that is not killed";
  endswitch;
end;

-- ISSUE

function ready(c: ctx_t; i: pos_t): boolean;
var op: op_t;
begin
  if i >= job[c].count | job[c].kill then
    return false;
  endif;
  if ent[c][i].state != E_WAIT then
    return false;
  endif;
  if blocked(c, i) then
    return false;
  endif;
  op := ent[c][i].op;
  if op = OP_FREE | op = OP_FENCE then
    return true;
  endif;
  if unit[unit_of(op)].state != U_IDLE then
    return false;
  endif;
  return !allocates(op) | ent[c][i].charged;
end;

function reissue_ready(c: ctx_t; i: pos_t): boolean;
begin
  return i < job[c].count & !job[c].kill & ent[c][i].state = E_RETRY
         & unit[unit_of(ent[c][i].op)].state = U_IDLE;
end;

procedure start_unit(c: ctx_t; i: pos_t);
var u: unit_t;
begin
  u := unit_of(ent[c][i].op);
  unit[u].state := U_RUN;
  unit[u].ctx := c;
  unit[u].pos := i;
end;

procedure reissue(c: ctx_t; i: pos_t);
var v: vid_t;
begin
  if reads(ent[c][i].op) then
    if !holds_source(c, i) then
      error "reissue source no longer held";
    endif;
  endif;
  if allocates(ent[c][i].op) then
    v := ent[c][i].dst;
    assert ver[v].ctx = c & ver[v].tag = i & !ver[v].committed
      "reissue writes another version";
    assert !isundefined(ver[v].page) "reissue lost its destination page";
  endif;
  start_unit(c, i);
  ent[c][i].tries := 2;
  ent[c][i].state := E_RUN;
end;

-- Issue for one context, oldest entry first, at most one entry a cycle.
procedure issue_from(c: ctx_t);
begin
  for i: pos_t do
    if reissue_ready(c, i) then
      reissue(c, i);
      return;
    endif;
    if ready(c, i) then
      if ent[c][i].op = OP_FREE | ent[c][i].op = OP_FENCE then
        ent[c][i].commit := true;
        ent[c][i].state := E_DONE;
      else
        if reads(ent[c][i].op) then
          assert producer_clean(c, ent[c][i].src) "source read before its producer retired clean";
        endif;
        start_unit(c, i);
        ent[c][i].tries := 1;
        ent[c][i].state := E_RUN;
      endif;
      return;
    endif;
  endfor;
end;

-- The oldest uncharged writer of a context, if it is the oldest entry that
-- has not retired and nothing retired can still lower the context's use.
function quota_open(c: ctx_t): boolean;
begin
  if job[c].phase != J_ACTIVE then
    return false;
  endif;
  for i: pos_t do
    if i < job[c].count then
      if !retired(c, i) & allocates(ent[c][i].op) & !ent[c][i].charged then
        return oldest_unretired(c, i) & settled(c);
      endif;
    endif;
  endfor;
  return false;
end;

-- The reservation port takes the oldest uncharged writer of a context.
-- Returns true if it charged one. The quota decision uses the state at the
-- start of the cycle.
function reserve_for(c: ctx_t; open: boolean): boolean;
begin
  if job[c].phase != J_ACTIVE | job[c].kill then
    return false;
  endif;
  for i: pos_t do
    if i < job[c].count then
      if !retired(c, i) & allocates(ent[c][i].op) & !ent[c][i].charged then
        if ent[c][i].state != E_WAIT then
          return false;
        endif;
        if job[c].used < job[c].peak then
          job[c].used := job[c].used + 1;
          ent[c][i].charged := true;
          undefine ent[c][i].peak;
          return true;
        endif;
        if open then
          assert ent[c][i].peak > job[c].declared "quota fault on a job within its declared peak";
          job[c].kill := true;
        endif;
        return false;
      endif;
    endif;
  endfor;
  return false;
end;

-- EXPANDER

function can_dispatch(c: ctx_t): boolean;
begin
  return job[c].phase = J_ACTIVE & !job[c].kill & !job[c].ended
         & job[c].count < OPS & dispatched < TOTAL_OPS & window_count() < WINDOW;
end;

function may_abort(c: ctx_t): boolean;
begin
  return job[c].phase = J_ACTIVE & !job[c].kill & aborts < ABORTS & in_flight(c);
end;

function op_valid(c: ctx_t; op: op_t): boolean;
begin
  switch op
  case OP_NONE:
    return true;
  case OP_END:
    return job[c].phase = J_ACTIVE & !job[c].kill & !job[c].ended;
  case OP_ABORT:
    return may_abort(c);
  case OP_LOAD, OP_FENCE:
    return can_dispatch(c);
  else
    return can_dispatch(c) & !isundefined(job[c].shadow);
  endswitch;
end;

-- A micro-operation is taken only while the bind port is free.
procedure dispatch(c: ctx_t; op: op_t);
var i: pos_t;
begin
  if op = OP_NONE | job[c].phase != J_ACTIVE | job[c].kill | job[c].ended then
    return;
  endif;
  if op = OP_ABORT then
    aborts := aborts + 1;
    job[c].kill := true;
    return;
  endif;
  if op = OP_END then
    job[c].ended := true;
    undefine job[c].shadow;
    return;
  endif;
  if port_holds() then
    return;
  endif;
  i := job[c].count;
  ent[c][i].op := op;
  ent[c][i].state := E_PORT;
  ent[c][i].charged := false;
  if reads(op) then
    ent[c][i].want := job[c].shadow;
  endif;
  if allocates(op) then
    if isundefined(job[c].shadow) then
      ent[c][i].peak := 1;
    else
      ent[c][i].peak := 2;
    endif;
    job[c].shadow := i;
  elsif op = OP_FREE then
    undefine job[c].shadow;
  endif;
  job[c].count := i + 1;
  dispatched := dispatched + 1;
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
    undefine job[c].sweep;
    undefine job[c].shadow;
    undefine latest[c];
    undefine committed[c];
    for i: pos_t do
      undefine ent[c][i];
    endfor;
  endfor;
  for v: vid_t do
    undefine ver[v];
  endfor;
  for p: page_t do
    undefine owner[p];
  endfor;
  free_count := 0;
  for k: 0 .. PAGES - 1 do
    undefine free_list[k];
  endfor;
  for p: page_t do
    push_page(p);
  endfor;
  vid_count := 0;
  for k: 0 .. VERSIONS - 1 do
    undefine vid_list[k];
    undefine release_list[k];
  endfor;
  for v: vid_t do
    push_vid(v);
  endfor;
  release_count := 0;
  undefine retire_reg;
  undefine t1;
  undefine t2;
  for u: unit_t do
    unit[u].state := U_IDLE;
    undefine unit[u].ctx;
    undefine unit[u].pos;
    undefine unit[u].status;
    undefine result[u];
  endfor;
  for k: 0 .. CTXS - 1 do
    undefine arrival[k];
  endfor;
  arrivals := 0;
  pool := PAGES;
  dispatched := 0;
  faults := 0;
  aborts := 0;
  resting := false;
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

-- CLOCK

function all_done(): boolean;
begin
  return forall c: ctx_t do job[c].phase = J_DONE endforall;
end;

function status_of(r: result_t): status_t;
begin
  switch r
  case R_CLEAN:
    return ST_CLEAN;
  case R_RESIDUE:
    return ST_RESIDUE;
  else
    return ST_UNCORRECTABLE;
  endswitch;
end;

function holds_anything(c: ctx_t; i: pos_t): boolean;
begin
  return ent[c][i].charged | !isundefined(ent[c][i].src) | !isundefined(ent[c][i].dst)
         | ent[c][i].op = OP_FREE & ent[c][i].commit;
end;

-- One entry leaves the window per cycle. Its RETIRE enters T1 in the next
-- cycle, ahead of any other table operation.
procedure retire_one(first: ctx_t; second: ctx_t);
var c: ctx_t;
begin
  for k: 0 .. 1 do
    if k = 0 then
      c := first;
    else
      c := second;
    endif;
    for i: pos_t do
      if i < job[c].count then
        if ent[c][i].state = E_DONE then
          if holds_anything(c, i) then
            ent[c][i].state := E_RETIRING;
            retire_reg.ctx := c;
            retire_reg.pos := i;
          else
            undefine ent[c][i];
            ent[c][i].state := E_RETIRED;
          endif;
          return;
        endif;
      endif;
    endfor;
  endfor;
end;

-- A writer's BIND waits in the port until a version number is free for
-- it, counting the one that a BIND now in T1 will pop.
function bind_waiting(): boolean;
var spare: vcount_t;
begin
  spare := vid_count;
  if !isundefined(t1.kind) then
    if t1.kind = T_BIND & job[t1.ctx].phase != J_CLOSING
       & allocates(ent[t1.ctx][t1.pos].op) & spare > 0 then
      spare := spare - 1;
    endif;
  endif;
  for c: ctx_t do
    for i: pos_t do
      if i < job[c].count then
        if ent[c][i].state = E_PORT then
          return job[c].phase = J_CLOSING | !allocates(ent[c][i].op) | spare > 0;
        endif;
      endif;
    endfor;
  endfor;
  return false;
end;

procedure start_table(var t1: stage_t; kind: table_op_t; c: ctx_t);
begin
  t1.kind := kind;
  t1.ctx := c;
end;

procedure select_table(var next1: stage_t; first: ctx_t; second: ctx_t);
var c: ctx_t;
begin
  undefine next1;
  if !isundefined(retire_reg.ctx) then
    start_table(next1, T_RETIRE, retire_reg.ctx);
    next1.pos := retire_reg.pos;
    undefine retire_reg;
    return;
  endif;
  if bind_waiting() then
    for c: ctx_t do
      for i: pos_t do
        if i < job[c].count then
          if ent[c][i].state = E_PORT then
            start_table(next1, T_BIND, c);
            next1.pos := i;
            ent[c][i].state := E_BIND;
          endif;
        endif;
      endfor;
    endfor;
    return;
  endif;
  for k: 0 .. 1 do
    if k = 0 then
      c := first;
    else
      c := second;
    endif;
    if job[c].phase = J_CLOSING & job[c].sweep = 0 then
      start_table(next1, T_SWEEP, c);
      job[c].sweep := 1;
      return;
    endif;
  endfor;
end;

-- A context completes once it holds nothing anywhere.
function may_complete(c: ctx_t): boolean;
begin
  return job[c].phase = J_CLOSING & job[c].sweep = 2 & all_applied(c)
         & !unit_holds(c) & !table_holds(c) & !release_holds(c)
         & versions_of(c) = 0 & job[c].used = 0 & job[c].peak = 0;
end;

-- A unit result is set before the cycle that reports it. A unit with no
-- result set keeps running.
ruleset u: unit_t; r: result_t do
  rule "unit result"
    unit[u].state = U_RUN & isundefined(result[u]) & !unit_needs_page(u)
    & (r = R_CLEAN | faults < FAULTS)
  ==>
  begin
    result[u] := r;
    if r != R_CLEAN then
      faults := faults + 1;
    endif;
  end;
end;

-- One rule firing is one clock cycle. The parameters are the other inputs of
-- the cycle: which context the round-robin arbiters favour, and a new
-- micro-operation for context dc or a host abort of it.
ruleset first: ctx_t; dc: ctx_t; op: op_t do
  rule "cycle"
    op_valid(dc, op) & !all_done()
  ==>
  var second: ctx_t;
      next1: stage_t;
      next2: stage_t;
      killed: array [ctx_t] of boolean;
      open: array [ctx_t] of boolean;
      running: array [unit_t] of boolean;
  begin
    for c: ctx_t do
      killed[c] := job[c].kill;
      open[c] := quota_open(c);
      if c != first then
        second := c;
      endif;
    endfor;
    for u: unit_t do
      running[u] := unit[u].state = U_RUN;
    endfor;

    -- table slot
    select_table(next1, first, second);

    -- scoreboard decisions on registered state
    retire_one(first, second);
    issue_from(first);
    issue_from(second);
    if !reserve_for(first, open[first]) then
      if reserve_for(second, open[second]) then
      endif;
    endif;
    for u: unit_t do
      if unit[u].state = U_REPORT then
        take_completion(u);
      endif;
    endfor;

    -- units
    for u: unit_t do
      if running[u] then
        if isundefined(result[u]) then
          unit_step(u, ST_RUN, killed[unit[u].ctx]);
        else
          unit_step(u, status_of(result[u]), killed[unit[u].ctx]);
        endif;
      endif;
      undefine result[u];
    endfor;
    if running[0] & unit_needs_page(0) & !killed[unit[0].ctx] then
      allocate(0);
    elsif running[1] & unit_needs_page(1) & !killed[unit[1].ctx] then
      allocate(1);
    endif;

    -- release engine and table pipeline
    release_step();

    -- T1 reads what T2 writes in the same cycle.
    write_stage();
    read_stage(next2);
    t1 := next1;
    t2 := next2;

    -- close and completion
    for c: ctx_t do
      if job[c].phase = J_ACTIVE then
        if killed[c] then
          start_close(c);
        elsif job[c].ended & !job[c].kill & all_left(c) then
          start_close(c);
        endif;
      endif;
    endfor;
    for c: ctx_t do
      if may_complete(c) then
        assert job[c].used = 0 & job[c].peak = 0 "reservation not returned in full";
        job[c].phase := J_DONE;
        undefine job[c].declared;
        undefine job[c].peak;
        undefine job[c].used;
        undefine job[c].sweep;
        job[c].ended := false;
        job[c].kill := false;
        job[c].count := 0;
        for i: pos_t do
          undefine ent[c][i];
        endfor;
      endif;
    endfor;

    -- a kill drops waiting entries and discards retries
    for c: ctx_t do
      if killed[c] & (job[c].phase = J_ACTIVE | job[c].phase = J_CLOSING) then
        for i: pos_t do
          if i < job[c].count then
            if ent[c][i].state = E_WAIT | ent[c][i].state = E_RETRY then
              ent[c][i].commit := false;
              ent[c][i].state := E_DONE;
            endif;
          endif;
        endfor;
      endif;
    endfor;

    -- expander input
    dispatch(dc, op);
    for c: ctx_t do
      if job[c].phase = J_ACTIVE then
        if job[c].kill then
          undefine job[c].shadow;
        endif;
      endif;
    endfor;
  end;
end;

-- Once every job is done the model alternates between two states, so the
-- end is not taken for a stutter.
rule "rest"
  all_done()
==>
begin
  resting := !resting;
end;

-- PROPERTIES

function holders(v: vid_t): ref_t;
var n: ref_t;
    c: ctx_t;
begin
  n := 0;
  c := ver[v].ctx;
  if !isundefined(latest[c]) then
    if latest[c] = v then
      n := n + 1;
    endif;
  endif;
  if !isundefined(committed[c]) then
    if committed[c] = v then
      n := n + 1;
    endif;
  endif;
  for i: pos_t do
    if !isundefined(ent[c][i].state) then
      if ent[c][i].state != E_RETIRED then
        if !isundefined(ent[c][i].src) then
          if ent[c][i].src = v then
            n := n + 1;
          endif;
        endif;
        if !isundefined(ent[c][i].dst) then
          if ent[c][i].dst = v then
            n := n + 1;
          endif;
        endif;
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

invariant "page owner and version disagree"
  forall p: page_t do
    !isundefined(owner[p].ctx)
    -> !isundefined(ver[owner[p].version].ctx)
       & ver[owner[p].version].page = p
       & ver[owner[p].version].ctx = owner[p].ctx
  endforall;

invariant "page neither free nor owned exactly once"
  forall p: page_t do
    (isundefined(owner[p].ctx)
     -> exists k: 0 .. PAGES - 1 do !isundefined(free_list[k]) & free_list[k] = p endexists)
    & forall k: 0 .. PAGES - 1 do
        forall m: 0 .. PAGES - 1 do
          k < m & !isundefined(free_list[k]) & !isundefined(free_list[m])
          -> free_list[k] != free_list[m]
        endforall
      endforall
  endforall;

invariant "free page with an owner"
  forall k: 0 .. PAGES - 1 do
    !isundefined(free_list[k]) -> isundefined(owner[free_list[k]].ctx)
  endforall;

invariant "committed bit on a page that is not committed"
  forall p: page_t do
    !isundefined(owner[p].ctx)
    -> (owner[p].committed -> ver[owner[p].version].committed)
  endforall;

invariant "reservations not conserved"
  pool + reserved() = PAGES & free_count >= pool
  & forall c: ctx_t do
      job[c].phase = J_ACTIVE | job[c].phase = J_CLOSING
      -> pages_owned(c) <= job[c].used & job[c].used <= job[c].peak
    endforall;

invariant "version number in use and free"
  forall k: 0 .. VERSIONS - 1 do
    !isundefined(vid_list[k]) -> isundefined(ver[vid_list[k]].ctx)
  endforall;

invariant "reference count and holders disagree"
  forall v: vid_t do
    !isundefined(ver[v].ctx) -> ver[v].ref = holders(v)
  endforall;

invariant "version released before its last reader"
  forall c: ctx_t do
    forall i: pos_t do
      i < job[c].count & !job[c].kill & job[c].phase = J_ACTIVE
      -> (!isundefined(ent[c][i].state)
          -> ((ent[c][i].state = E_WAIT | ent[c][i].state = E_RUN
               | ent[c][i].state = E_RETRY)
              & reads(ent[c][i].op)
              -> holds_source(c, i)))
    endforall
  endforall;
