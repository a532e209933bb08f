-- CONSTANTS

const
  CTXS: 2;
  PAGES: 2;
  VERSIONS: 3;
  OPS: 3;            -- micro-operations per job, JOB_END not counted
  TOTAL_OPS: 3;      -- micro-operations over both jobs
  WINDOW: 2;
  MAX_PEAK: 2;
  FAULTS: 1;
  ABORTS: 1;
  MAX_REF: 4;
  DEFERRED: 2;       -- deferred drop queue

-- TYPES

type
  ctx_t: scalarset(CTXS);
  page_t: scalarset(PAGES);
  vid_t: scalarset(VERSIONS);
  pos_t: 0 .. OPS - 1;
  count_t: 0 .. OPS;
  pages_t: 0 .. PAGES;
  vcount_t: 0 .. VERSIONS;
  dcount_t: 0 .. DEFERRED;
  peak_t: 1 .. MAX_PEAK;
  unit_t: 0 .. 1;    -- 0 data DMA, 1 NTT
  ref_t: 0 .. MAX_REF;
  wide_t: -MAX_REF .. 2 * MAX_REF;

  -- One handle per context, and NTT is in place. The last three values are
  -- expander inputs of a cycle, not micro-operations.
  op_t: enum { OP_LOAD, OP_STORE, OP_NTT, OP_FREE, OP_FENCE, OP_NONE, OP_END, OP_ABORT };

  entry_state_t: enum {
    E_PORT,            -- in the bind port, stepper not started
    E_BIND,            -- bind stepper holds it, slot open
    E_WAIT,
    E_RUN,
    E_RETRY,
    E_DONE,            -- waiting for the retire port
    E_RETIRING,        -- left the window, slot not yet closed
    E_RETIRED          -- every retire step issued, slot closed
  };

  step_kind_t: enum { K_BSRC, K_BDST, K_RSRC, K_RDST, K_SWEEP, K_DEC };
  count_op_t: enum { C_INC, C_DEC1, C_DEC2, C_SET };
  bind_phase_t: enum { B_SRC, B_DST, B_DRAIN, B_SETTLE, B_READY };
  ret_phase_t: enum { R_SRC, R_DST, R_NONE };
  engine_t: enum { G_WAIT, G_RUN };
  sweep_t: enum { SW_PEND, SW_ENGINE, SW_DONE };
  status_t: enum { ST_RUN, ST_CLEAN, ST_RESIDUE, ST_UNCORRECTABLE, ST_ABORTED };
  result_t: enum { R_CLEAN, R_RESIDUE, R_UNCORRECTABLE };
  unit_state_t: enum { U_IDLE, U_RUN, U_REPORT };
  phase_t: enum { J_IDLE, J_QUEUED, J_ACTIVE, J_CLOSING, J_DONE };

  entry_t: record
    op: op_t;
    state: entry_state_t;
    want: pos_t;       -- producer that program order reads
    src: vid_t;        -- source binding, until its retire step passes S1
    dst: vid_t;        -- destination binding, likewise
    has_src: boolean;  -- slot record, cleared for a bind of a closing context
    has_dst: boolean;
    charged: boolean;
    asked: boolean;    -- reservation request outstanding
    seen: boolean;     -- a retire of the context was sent since it asked
    paged: boolean;    -- a page was popped for it
    tries: 0 .. 2;
    commit: boolean;
    peak: pages_t;
  end;

  version_t: record
    ctx: ctx_t;
    tag: pos_t;        -- producer position
    ref: ref_t;        -- count in the count RAM
    page: page_t;
    committed: boolean;
  end;

  owner_t: record
    ctx: ctx_t;
    version: vid_t;
    committed: boolean;
  end;

  -- Control pipeline step. The handle words are those read in S0.
  step_t: record
    kind: step_kind_t;
    ctx: ctx_t;
    pos: pos_t;
    ver: vid_t;        -- new version of a writer, or a deferred drop
    commit: boolean;
    free: boolean;
    latest: vid_t;
    committed: vid_t;
  end;

  count_step_t: record
    kind: count_op_t;
    ver: vid_t;
    ctx: ctx_t;
  end;

  drop_t: record
    ver: vid_t;
    ctx: ctx_t;
  end;

  slot_ref_t: record
    ctx: ctx_t;
    pos: pos_t;
  end;

  answer_t: record
    ctx: ctx_t;
    pos: pos_t;
    fit: boolean;
    final: boolean;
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
    sweep: sweep_t;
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
  drop_list: array [0 .. DEFERRED - 1] of drop_t;
  drop_count: dcount_t;
  s0: step_t;
  s1: step_t;
  forward: ctx_t;                         -- handle row written by S1 in the last cycle
  rd: count_step_t;
  s2: count_step_t;
  sweep_passed: boolean;                 -- a retire step went past the waiting SWEEP
  bind_at: slot_ref_t;                    -- bind stepper
  bind_phase: bind_phase_t;
  ret_at: slot_ref_t;                     -- retire stepper
  ret_phase: ret_phase_t;
  ret_commit: boolean;
  ret_list: array [0 .. WINDOW - 1] of slot_ref_t;
  ret_count: 0 .. WINDOW;
  retire_reg: slot_ref_t;                 -- retire sent in the last cycle
  engine_ctx: ctx_t;                      -- sweep engine
  engine: engine_t;
  marked: array [ctx_t] of boolean;       -- a writer's B_DST entered S0 since the last SWEEP
  rsv_head: slot_ref_t;                   -- reservation request held by the port
  rsv_answer: answer_t;                   -- registered answer, charge lands with it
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

procedure push_drop(v: vid_t; c: ctx_t);
begin
  if drop_count = DEFERRED then
    error "deferred drop queue overflow";
  endif;
  drop_list[drop_count].ver := v;
  drop_list[drop_count].ctx := c;
  drop_count := drop_count + 1;
end;

procedure pop_drop();
begin
  for k: 0 .. DEFERRED - 2 do
    if isundefined(drop_list[k + 1].ver) then
      undefine drop_list[k];
    else
      drop_list[k] := drop_list[k + 1];
    endif;
  endfor;
  undefine drop_list[DEFERRED - 1];
  drop_count := drop_count - 1;
end;

procedure push_retire(c: ctx_t; i: pos_t);
begin
  ret_list[ret_count].ctx := c;
  ret_list[ret_count].pos := i;
  ret_count := ret_count + 1;
end;

procedure pop_retire();
begin
  for k: 0 .. WINDOW - 2 do
    if isundefined(ret_list[k + 1].ctx) then
      undefine ret_list[k];
    else
      ret_list[k] := ret_list[k + 1];
    endif;
  endfor;
  undefine ret_list[WINDOW - 1];
  ret_count := ret_count - 1;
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

-- The port register holds a micro-operation from dispatch until its bind
-- has been handed back.
function port_holds(): boolean;
begin
  for c: ctx_t do
    for i: pos_t do
      if i < job[c].count then
        if ent[c][i].state = E_PORT | ent[c][i].state = E_BIND then
          return true;
        endif;
      endif;
    endfor;
  endfor;
  return false;
end;

function retire_sent(c: ctx_t): boolean;
begin
  if isundefined(retire_reg.ctx) then
    return false;
  endif;
  return retire_reg.ctx = c;
end;

-- Every entry of the context has left the window and its last retire has
-- been sent.
function sb_empty(c: ctx_t): boolean;
begin
  for i: pos_t do
    if i < job[c].count then
      if !retired(c, i) then
        return false;
      endif;
    endif;
  endfor;
  return !retire_sent(c);
end;

-- MEMORY MANAGER VIEW

function step_of(s: step_t; c: ctx_t): boolean;
begin
  if isundefined(s.kind) then
    return false;
  endif;
  return s.ctx = c;
end;

function count_step_of(s: count_step_t; c: ctx_t): boolean;
begin
  if isundefined(s.kind) then
    return false;
  endif;
  return s.ctx = c;
end;

function pipe_holds(c: ctx_t): boolean;
begin
  return step_of(s0, c) | step_of(s1, c) | count_step_of(rd, c) | count_step_of(s2, c);
end;

function drop_holds(c: ctx_t): boolean;
begin
  for k: 0 .. DEFERRED - 1 do
    if !isundefined(drop_list[k].ctx) then
      if drop_list[k].ctx = c then
        return true;
      endif;
    endif;
  endfor;
  return false;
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

-- A slot is open from the start of its bind until its last retire step is
-- issued.
function occupied(c: ctx_t): boolean;
begin
  for i: pos_t do
    if i < job[c].count then
      if ent[c][i].state != E_PORT & ent[c][i].state != E_RETIRED then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function retiring(c: ctx_t): boolean;
begin
  for i: pos_t do
    if i < job[c].count then
      if ent[c][i].state = E_RETIRING then
        return true;
      endif;
    endif;
  endfor;
  return retire_sent(c);
end;

-- Nothing that has retired can still lower the context's use.
function settled(c: ctx_t): boolean;
begin
  return !retiring(c) & !pipe_holds(c) & !drop_holds(c) & !release_holds(c);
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

-- The memory manager's own test of an empty context: no open slot, no
-- reservation, charge, page or version.
function clean(c: ctx_t): boolean;
begin
  return !occupied(c) & job[c].peak = 0 & job[c].used = 0
         & pages_owned(c) = 0 & versions_of(c) = 0;
end;

function closing(c: ctx_t): boolean;
begin
  return job[c].phase = J_CLOSING;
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

-- The producer has left the window clean, whether or not its retire has
-- been applied.
function producer_clean(c: ctx_t; v: vid_t): boolean;
var j: pos_t;
begin
  if ver[v].committed then
    return true;
  endif;
  j := ver[v].tag;
  return retired(c, j) & ent[c][j].commit;
end;

function holds_source(c: ctx_t; i: pos_t): boolean;
var v: vid_t;
begin
  v := ent[c][i].src;
  if isundefined(v) then
    return false;
  endif;
  if isundefined(ver[v].ctx) then
    return false;
  endif;
  return ver[v].ctx = c & ver[v].tag = ent[c][i].want;
end;

-- RESERVATION COUNTERS

-- A closing context hands back what it no longer uses at once.
procedure give_back(c: ctx_t; n: pages_t);
begin
  if job[c].used < n then
    error "charge underflow";
  endif;
  job[c].used := job[c].used - n;
  if job[c].phase = J_CLOSING then
    if job[c].peak < n then
      error "reservation underflow";
    endif;
    job[c].peak := job[c].peak - n;
    pool := pool + n;
  endif;
end;

procedure start_close(c: ctx_t);
begin
  pool := pool + job[c].peak - job[c].used;
  job[c].peak := job[c].used;
  job[c].phase := J_CLOSING;
  job[c].sweep := SW_PEND;
end;

-- CONTROL PIPELINE

procedure copy_vid(var target: vid_t; var origin: vid_t);
begin
  if isundefined(origin) then
    undefine target;
  else
    target := origin;
  endif;
end;

procedure count_step(var next: count_step_t; kind: count_op_t; v: vid_t; c: ctx_t);
begin
  next.kind := kind;
  next.ver := v;
  next.ctx := c;
end;

function delta(kind: count_op_t; n: wide_t): wide_t;
begin
  switch kind
  case C_INC:
    return n + 1;
  case C_DEC1:
    return n - 1;
  case C_DEC2:
    return n - 2;
  else
    return 2;
  endswitch;
end;

-- S2 reads, changes and writes one count. The forwarding of the two writes
-- still ahead of the count RAM makes this one step.
procedure count_stage();
var v: vid_t;
    n: wide_t;
begin
  if isundefined(s2.kind) then
    return;
  endif;
  v := s2.ver;
  if isundefined(ver[v].ctx) then
    error "count step on a released version";
  endif;
  if s2.kind != C_SET & ver[v].ref = 0 then
    error "count step on a version whose count reached zero";
  endif;
  n := delta(s2.kind, ver[v].ref);
  if n < 0 then
    error "reference count underflow";
  endif;
  if n > MAX_REF then
    error "reference count overflow";
  endif;
  ver[v].ref := n;
  if n = 0 then
    push_release(v);
  endif;
end;

-- S1 writes the handle row and the bind table and sends one count step on.
-- The handle row is the one read in S0, or the row that S1 wrote in the
-- last cycle when the step ahead wrote the same row.
procedure table_stage(var next: count_step_t; var wrote: boolean);
var c: ctx_t;
    i: pos_t;
    lv: vid_t;
    cv: vid_t;
    v: vid_t;
begin
  undefine next;
  wrote := false;
  if isundefined(s1.kind) then
    return;
  endif;
  c := s1.ctx;
  if s1.kind != K_SWEEP & s1.kind != K_DEC then
    i := s1.pos;
  endif;
  undefine lv;
  undefine cv;
  if !isundefined(forward) & forward = c then
    copy_vid(lv, latest[c]);
    copy_vid(cv, committed[c]);
  else
    copy_vid(lv, s1.latest);
    copy_vid(cv, s1.committed);
  endif;

  switch s1.kind
  case K_BSRC:
    if isundefined(lv) then
      error "bind of an unmapped handle";
    endif;
    if ver[lv].ctx != c | ver[lv].tag != ent[c][i].want then
      error "source bound to a version other than its producer";
    endif;
    ent[c][i].src := lv;
    count_step(next, C_INC, lv, c);

  case K_BDST:
    if !s1.free then
      v := s1.ver;
      if !isundefined(ver[v].ctx) then
        error "version number handed out twice";
      endif;
      ver[v].ctx := c;
      ver[v].tag := i;
      ver[v].ref := 0;
      ver[v].committed := false;
      latest[c] := v;
      ent[c][i].dst := v;
      count_step(next, C_SET, v, c);
      if !isundefined(lv) then
        push_drop(lv, c);
      endif;
    else
      if isundefined(lv) then
        error "FREE of an unmapped handle";
      endif;
      undefine latest[c];
      count_step(next, C_DEC1, lv, c);
    endif;
    wrote := true;

  case K_RSRC:
    if !isundefined(ent[c][i].src) then
      count_step(next, C_DEC1, ent[c][i].src, c);
      undefine ent[c][i].src;
    endif;

  case K_RDST:
    if s1.commit then
      if !s1.free then
        v := ent[c][i].dst;
        if isundefined(ver[v].page) then
          error "commit of a version without its page";
        endif;
        ver[v].committed := true;
        owner[ver[v].page].committed := true;
        committed[c] := v;
        undefine ent[c][i].dst;
      else
        if isundefined(cv) then
          error "FREE of a handle with no committed version";
        endif;
        undefine committed[c];
      endif;
      if !isundefined(cv) then
        assert ver[cv].tag < i "commits of one handle out of program order";
        count_step(next, C_DEC1, cv, c);
      endif;
      wrote := true;
    elsif !s1.free then
      if !isundefined(ent[c][i].dst) then
        count_step(next, C_DEC1, ent[c][i].dst, c);
        undefine ent[c][i].dst;
      endif;
    endif;

  case K_SWEEP:
    if !isundefined(lv) & !isundefined(cv) then
      if lv = cv then
        count_step(next, C_DEC2, lv, c);
      else
        count_step(next, C_DEC1, lv, c);
        push_drop(cv, c);
      endif;
    elsif !isundefined(lv) then
      count_step(next, C_DEC1, lv, c);
    elsif !isundefined(cv) then
      count_step(next, C_DEC1, cv, c);
    endif;
    undefine latest[c];
    undefine committed[c];
    wrote := true;

  case K_DEC:
    count_step(next, C_DEC1, s1.ver, c);
  endswitch;

  -- A step that changes one word of the row writes the other back as read.
  if s1.kind = K_BDST then
    copy_vid(committed[c], cv);
  elsif wrote & s1.kind = K_RDST then
    copy_vid(latest[c], lv);
  endif;
end;

-- S0 reads the handle row before S1 writes in the same cycle.
procedure read_stage(var next: step_t);
var c: ctx_t;
begin
  undefine next;
  if isundefined(s0.kind) then
    return;
  endif;
  next := s0;
  c := s0.ctx;
  if s0.kind = K_BSRC | s0.kind = K_BDST | s0.kind = K_SWEEP | s0.kind = K_RDST & s0.commit then
    copy_vid(next.latest, latest[c]);
  endif;
  if s0.kind = K_BDST | s0.kind = K_SWEEP | s0.kind = K_RDST & s0.commit then
    copy_vid(next.committed, committed[c]);
  endif;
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

-- STEP SOURCES

function bind_step_valid(): boolean;
begin
  if isundefined(bind_at.ctx) then
    return false;
  endif;
  switch bind_phase
  case B_SRC:
    return true;
  case B_DST:
    return ent[bind_at.ctx][bind_at.pos].op = OP_FREE | vid_count > 0;
  else
    return false;
  endswitch;
end;

function ret_step_valid(): boolean;
begin
  if isundefined(ret_at.ctx) then
    return false;
  endif;
  return ret_phase != R_NONE;
end;

function sweep_step_valid(): boolean;
begin
  if isundefined(engine_ctx) then
    return false;
  endif;
  return engine = G_RUN & marked[engine_ctx];
end;

function skips_dst(c: ctx_t; i: pos_t; commit: boolean): boolean;
begin
  return !ent[c][i].has_dst | ent[c][i].op = OP_FREE & !commit;
end;

-- The slot closes with its last retire step, or at once for a retire with no
-- step, and the charge that no page took goes back.
procedure close_slot(c: ctx_t; i: pos_t);
begin
  if ent[c][i].charged & !ent[c][i].paged then
    give_back(c, 1);
  endif;
  ent[c][i].state := E_RETIRED;
  undefine ent[c][i].want;
  undefine ent[c][i].has_src;
  undefine ent[c][i].has_dst;
  undefine ent[c][i].charged;
  undefine ent[c][i].asked;
  undefine ent[c][i].seen;
  undefine ent[c][i].paged;
  undefine ent[c][i].tries;
  undefine ent[c][i].peak;
end;

procedure finish_retire();
begin
  close_slot(ret_at.ctx, ret_at.pos);
  undefine ret_at;
  undefine ret_phase;
  undefine ret_commit;
end;

procedure load_retire();
var c: ctx_t;
    i: pos_t;
begin
  c := ret_list[0].ctx;
  i := ret_list[0].pos;
  pop_retire();
  ret_at.ctx := c;
  ret_at.pos := i;
  ret_commit := ent[c][i].commit;
  if ent[c][i].has_src then
    ret_phase := R_SRC;
  elsif !skips_dst(c, i, ret_commit) then
    ret_phase := R_DST;
  else
    ret_phase := R_NONE;
  endif;
end;

-- One step enters S0 per cycle. Deferred drops go first, then retire steps.
-- The SWEEP goes ahead of bind steps, and behind retire steps until one of
-- them has passed it.
procedure issue_step(var next: step_t);
var c: ctx_t;
    i: pos_t;
begin
  undefine next;
  if drop_count > 0 then
    next.kind := K_DEC;
    next.ctx := drop_list[0].ctx;
    next.ver := drop_list[0].ver;
    pop_drop();
    return;
  endif;
  if sweep_step_valid() & (sweep_passed | !ret_step_valid()) then
    next.kind := K_SWEEP;
    next.ctx := engine_ctx;
    marked[engine_ctx] := false;
    job[engine_ctx].sweep := SW_DONE;
    undefine engine_ctx;
    undefine engine;
    sweep_passed := false;
    return;
  endif;

  if ret_step_valid() then
    c := ret_at.ctx;
    i := ret_at.pos;
    next.ctx := c;
    next.pos := i;
    if ret_phase = R_SRC then
      next.kind := K_RSRC;
      if skips_dst(c, i, ret_commit) then
        finish_retire();
      else
        ret_phase := R_DST;
      endif;
    else
      next.kind := K_RDST;
      next.commit := ret_commit & !closing(c);
      next.free := ent[c][i].op = OP_FREE;
      finish_retire();
    endif;
    if sweep_step_valid() then
      sweep_passed := true;
    endif;
    return;
  endif;

  if bind_step_valid() then
    c := bind_at.ctx;
    i := bind_at.pos;
    next.ctx := c;
    next.pos := i;
    if bind_phase = B_SRC then
      next.kind := K_BSRC;
      if ent[c][i].has_dst then
        bind_phase := B_DST;
      else
        bind_phase := B_DRAIN;
      endif;
    else
      next.kind := K_BDST;
      next.free := ent[c][i].op = OP_FREE;
      if !next.free then
        marked[c] := true;
      endif;
      if !next.free then
        next.ver := vid_list[0];
        pop_vid();
      endif;
      bind_phase := B_DRAIN;
    endif;
  endif;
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
  ent[c][i].paged := true;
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
          if !holds_source(c, i) then
            error "issue with its source not bound";
          endif;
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

-- RESERVATION PORT

-- Only the oldest uncharged writer of a context asks, once it is bound.
function request_for(c: ctx_t): boolean;
begin
  if job[c].phase != J_ACTIVE | job[c].kill then
    return false;
  endif;
  for i: pos_t do
    if i < job[c].count then
      if !retired(c, i) & allocates(ent[c][i].op) then
        if !ent[c][i].charged then
          if ent[c][i].state = E_WAIT & !ent[c][i].asked then
            rsv_head.ctx := c;
            rsv_head.pos := i;
            ent[c][i].asked := true;
            ent[c][i].seen := false;
            return true;
          endif;
          return false;
        endif;
      endif;
    endif;
  endfor;
  return false;
end;

function slot_bound(c: ctx_t; i: pos_t): boolean;
var s: entry_state_t;
begin
  s := ent[c][i].state;
  if s = E_WAIT | s = E_RUN | s = E_RETRY | s = E_DONE then
    return true;
  endif;
  if s = E_RETIRING & retire_sent(c) then
    return retire_reg.pos = i;
  endif;
  return false;
end;

procedure take_request(c: ctx_t; final: boolean);
var i: pos_t;
begin
  i := rsv_head.pos;
  undefine rsv_head;
  rsv_answer.ctx := c;
  rsv_answer.pos := i;
  rsv_answer.final := final;
  if job[c].phase = J_ACTIVE | job[c].phase = J_CLOSING then
    rsv_answer.fit := slot_bound(c, i) & job[c].used + 1 <= job[c].peak;
  else
    rsv_answer.fit := false;
  endif;
end;

-- The charge lands with the answer. A refusal faults the context only when
-- the writer is its oldest entry, no retire of the context was sent since
-- it asked, and the memory manager marked the refusal final.
procedure take_answer(var answer: answer_t);
var c: ctx_t;
    i: pos_t;
begin
  if isundefined(answer.ctx) then
    return;
  endif;
  c := answer.ctx;
  i := answer.pos;
  if isundefined(ent[c][i].state) then
    error "reservation answer for an entry that is gone";
  endif;
  if ent[c][i].state = E_RETIRED then
    error "charge or answer after the slot closed";
  endif;
  if answer.fit then
    job[c].used := job[c].used + 1;
    ent[c][i].charged := true;
    undefine ent[c][i].peak;
  elsif answer.final & !job[c].kill & job[c].phase = J_ACTIVE & !retired(c, i)
        & oldest_unretired(c, i) & !ent[c][i].seen then
    assert ent[c][i].peak > job[c].declared "quota fault on a job within its declared peak";
    job[c].kill := true;
  endif;
  ent[c][i].asked := false;
  ent[c][i].seen := false;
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
  ent[c][i].asked := false;
  ent[c][i].seen := false;
  ent[c][i].paged := false;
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
  for k: 0 .. DEFERRED - 1 do
    undefine drop_list[k];
  endfor;
  drop_count := 0;
  undefine s0;
  undefine s1;
  undefine forward;
  undefine rd;
  undefine s2;
  sweep_passed := false;
  undefine bind_at;
  undefine bind_phase;
  undefine ret_at;
  undefine ret_phase;
  undefine ret_commit;
  for k: 0 .. WINDOW - 1 do
    undefine ret_list[k];
  endfor;
  ret_count := 0;
  undefine retire_reg;
  undefine engine_ctx;
  undefine engine;
  for c: ctx_t do
    marked[c] := false;
  endfor;
  undefine rsv_head;
  undefine rsv_answer;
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

-- One entry leaves the window per cycle, and its retire reaches the memory
-- manager in the next cycle.
procedure retire_one(first: ctx_t; second: ctx_t; var sent: slot_ref_t);
var c: ctx_t;
begin
  undefine sent;
  for k: 0 .. 1 do
    if k = 0 then
      c := first;
    else
      c := second;
    endif;
    for i: pos_t do
      if i < job[c].count then
        if ent[c][i].state = E_DONE then
          ent[c][i].state := E_RETIRING;
          sent.ctx := c;
          sent.pos := i;
          for j: pos_t do
            if j < job[c].count then
              if !isundefined(ent[c][j].asked) then
                if ent[c][j].asked then
                  ent[c][j].seen := true;
                endif;
              endif;
            endif;
          endfor;
          return;
        endif;
      endif;
    endfor;
  endfor;
end;

-- A context completes once the scoreboard holds nothing of it and the
-- memory manager has swept it and finds it clean.
function may_complete(c: ctx_t): boolean;
begin
  if job[c].phase != J_CLOSING then
    return false;
  endif;
  return job[c].sweep = SW_DONE & sb_empty(c) & clean(c) & !unit_holds(c);
end;

function retire_in_pipe(s: step_t; c: ctx_t): boolean;
begin
  if !step_of(s, c) then
    return false;
  endif;
  return s.kind != K_SWEEP;
end;

function retire_left(c: ctx_t): boolean;
begin
  if retire_in_pipe(s0, c) | retire_in_pipe(s1, c) | count_step_of(rd, c)
     | count_step_of(s2, c) | drop_holds(c) | retiring(c) then
    return true;
  endif;
  if !isundefined(ret_at.ctx) then
    if ret_at.ctx = c then
      return true;
    endif;
  endif;
  return false;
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
      killed: array [ctx_t] of boolean;
      starting: array [ctx_t] of boolean;
      complete: array [ctx_t] of boolean;
      calm: array [ctx_t] of boolean;
      running: array [unit_t] of boolean;
      next0: step_t;
      next1: step_t;
      next_rd: count_step_t;
      wrote: boolean;
      written: ctx_t;
      bind_idle: boolean;
      bind_ctx: ctx_t;
      bind_was: bind_phase_t;
      bind_in_s0: boolean;
      ret_idle: boolean;
      engine_idle: boolean;
      engine_waiting: boolean;
      answer: answer_t;
      hold: boolean;
      sent: slot_ref_t;
  begin
    -- registered state
    for c: ctx_t do
      killed[c] := job[c].kill;
      starting[c] := job[c].phase = J_ACTIVE & (job[c].kill | job[c].ended & all_left(c));
      complete[c] := may_complete(c);
      calm[c] := settled(c);
      if c != first then
        second := c;
      endif;
    endfor;
    for u: unit_t do
      running[u] := unit[u].state = U_RUN;
    endfor;
    bind_idle := isundefined(bind_at.ctx);
    undefine bind_ctx;
    undefine bind_was;
    if !bind_idle then
      bind_ctx := bind_at.ctx;
      bind_was := bind_phase;
    endif;
    bind_in_s0 := false;
    if !isundefined(s0.kind) then
      bind_in_s0 := s0.kind = K_BSRC | s0.kind = K_BDST;
    endif;
    ret_idle := isundefined(ret_at.ctx);
    engine_idle := isundefined(engine_ctx);
    engine_waiting := false;
    if !engine_idle then
      engine_waiting := engine = G_WAIT;
    endif;
    undefine answer;
    if !isundefined(rsv_answer.ctx) then
      answer := rsv_answer;
    endif;
    undefine rsv_answer;

    -- scoreboard
    retire_one(first, second, sent);
    take_answer(answer);
    issue_from(first);
    issue_from(second);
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

    -- reservation port, held for a context whose close starts in this cycle
    -- and for one whose charge lands in it
    if !isundefined(rsv_head.ctx) then
      hold := starting[rsv_head.ctx];
      if !isundefined(answer.ctx) then
        if answer.fit & answer.ctx = rsv_head.ctx then
          hold := true;
        endif;
      endif;
      if !hold then
        take_request(rsv_head.ctx, calm[rsv_head.ctx]);
      endif;
    endif;
    if isundefined(rsv_head.ctx) then
      if !request_for(first) then
        if request_for(second) then
        endif;
      endif;
    endif;

    -- release engine
    release_step();

    -- control pipeline
    issue_step(next0);
    read_stage(next1);
    count_stage();
    undefine written;
    if !isundefined(s1.kind) then
      written := s1.ctx;
    endif;
    table_stage(next_rd, wrote);
    s2 := rd;
    rd := next_rd;
    s1 := next1;
    s0 := next0;
    if wrote then
      forward := written;
    else
      undefine forward;
    endif;

    -- retire stepper and retire port
    if !isundefined(ret_at.ctx) then
      if ret_phase = R_NONE then
        finish_retire();
      endif;
    endif;
    if ret_idle & ret_count > 0 then
      load_retire();
    endif;
    if !isundefined(retire_reg.ctx) then
      if ent[retire_reg.ctx][retire_reg.pos].has_src
         | ent[retire_reg.ctx][retire_reg.pos].has_dst then
        push_retire(retire_reg.ctx, retire_reg.pos);
      else
        close_slot(retire_reg.ctx, retire_reg.pos);
      endif;
    endif;
    undefine retire_reg;
    if !isundefined(sent.ctx) then
      retire_reg := sent;
    endif;

    -- bind stepper
    if !bind_idle then
      switch bind_was
      case B_DRAIN:
        if !bind_in_s0 then
          bind_phase := B_SETTLE;
        endif;
      case B_SETTLE:
        bind_phase := B_READY;
      case B_READY:
        ent[bind_at.ctx][bind_at.pos].state := E_WAIT;
        undefine bind_at;
        undefine bind_phase;
      else
      endswitch;
    else
      for c: ctx_t do
        for i: pos_t do
          if i < job[c].count then
            if ent[c][i].state = E_PORT then
              bind_at.ctx := c;
              bind_at.pos := i;
              ent[c][i].state := E_BIND;
              ent[c][i].has_src := reads(ent[c][i].op) & !closing(c);
              ent[c][i].has_dst := writes(ent[c][i].op) & !closing(c);
              if ent[c][i].has_src then
                bind_phase := B_SRC;
              elsif ent[c][i].has_dst then
                bind_phase := B_DST;
              else
                bind_phase := B_SETTLE;
              endif;
            endif;
          endif;
        endfor;
      endfor;
    endif;

    -- sweep engine, which waits while a bind of its context is under way
    if engine_idle then
      for k: 0 .. 1 do
        if isundefined(engine_ctx) then
          if k = 0 then
            if job[first].phase = J_CLOSING & job[first].sweep = SW_PEND then
              engine_ctx := first;
            endif;
          else
            if job[second].phase = J_CLOSING & job[second].sweep = SW_PEND then
              engine_ctx := second;
            endif;
          endif;
        endif;
      endfor;
      if !isundefined(engine_ctx) then
        engine := G_WAIT;
        job[engine_ctx].sweep := SW_ENGINE;
      endif;
    elsif engine_waiting then
      if bind_idle then
        engine := G_RUN;
      elsif bind_ctx != engine_ctx then
        engine := G_RUN;
      endif;
    elsif !isundefined(engine_ctx) then
      -- a sweep that finds no written handle ends without a step
      if !marked[engine_ctx] then
        job[engine_ctx].sweep := SW_DONE;
        undefine engine_ctx;
        undefine engine;
      endif;
    endif;

    -- close and completion
    for c: ctx_t do
      if starting[c] then
        start_close(c);
      endif;
    endfor;
    for c: ctx_t do
      if complete[c] then
        assert !retire_left(c) "kill acknowledged before every retire of the context was applied";
        assert !release_holds(c) "kill acknowledged with a release of the context pending";
        assert isundefined(latest[c]) & isundefined(committed[c])
          "kill acknowledged with a handle still mapped";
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
  endfor;
  return n;
end;

function drop_step(s: step_t; v: vid_t): boolean;
begin
  if isundefined(s.kind) then
    return false;
  endif;
  if s.kind != K_DEC then
    return false;
  endif;
  return s.ver = v;
end;

-- The count once every step already past S1 and every deferred drop has
-- landed.
function pending_count(v: vid_t): wide_t;
var n: wide_t;
begin
  n := ver[v].ref;
  if !isundefined(s2.kind) then
    if s2.ver = v then
      n := delta(s2.kind, n);
    endif;
  endif;
  if !isundefined(rd.kind) then
    if rd.ver = v then
      n := delta(rd.kind, n);
    endif;
  endif;
  for k: 0 .. DEFERRED - 1 do
    if !isundefined(drop_list[k].ver) then
      if drop_list[k].ver = v then
        n := n - 1;
      endif;
    endif;
  endfor;
  if drop_step(s0, v) then
    n := n - 1;
  endif;
  if drop_step(s1, v) then
    n := n - 1;
  endif;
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
    !isundefined(ver[v].ctx) -> pending_count(v) = holders(v)
  endforall;

invariant "version released before its last reader"
  forall c: ctx_t do
    forall i: pos_t do
      i < job[c].count & !job[c].kill & job[c].phase = J_ACTIVE
      -> (!isundefined(ent[c][i].state)
          -> ((ent[c][i].state = E_RUN | ent[c][i].state = E_RETRY)
              & reads(ent[c][i].op)
              -> holds_source(c, i)))
    endforall
  endforall;
