-- CONSTANTS

const
  CTXS: 2;
  PAGES: 3;
  VERSIONS: 3;
  OPS: 3;            -- micro-operations per job, JOB_END not counted
  TOTAL_OPS: 4;      -- micro-operations over both jobs
  WINDOW: 3;
  MAX_PEAK: 2;
  FAULTS: 2;
  ABORTS: 1;
  MAX_REF: 3;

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

  -- One handle per context, and NTT is in place. The last three values are
  -- expander inputs of a cycle, not micro-operations.
  op_t: enum { OP_LOAD, OP_STORE, OP_NTT, OP_FREE, OP_FENCE, OP_NONE, OP_END, OP_ABORT };

  entry_state_t: enum {
    E_WAIT,
    E_BIND,            -- BIND in the table pipeline
    E_RUN,
    E_RETRY,
    E_RETIRE_WAIT,     -- RETIRE waiting for the table pipeline
    E_RETIRE,          -- RETIRE or FREE in the table pipeline
    E_RETIRED
  };

  table_op_t: enum { T_BIND, T_RETIRE, T_FREE, T_DROP };
  status_t: enum { ST_RUN, ST_CLEAN, ST_RESIDUE, ST_UNCORRECTABLE, ST_ABORTED };
  result_t: enum { R_CLEAN, R_RESIDUE, R_UNCORRECTABLE };
  unit_state_t: enum { U_IDLE, U_BOOKED, U_RUN, U_REPORT };
  phase_t: enum { J_IDLE, J_QUEUED, J_ACTIVE, J_DROP, J_RELEASE, J_DONE };

  entry_t: record
    op: op_t;
    state: entry_state_t;
    want: pos_t;       -- producer that program order reads
    src: vid_t;        -- bound source version
    dst: vid_t;        -- version being written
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

  -- Table pipeline register. The counts are the values read in T1.
  stage_t: record
    kind: table_op_t;
    ctx: ctx_t;
    pos: pos_t;
    cur: vid_t;
    cur_ref: ref_t;
    wip: vid_t;
    new: vid_t;
    new_ref: ref_t;
    src: vid_t;
    src_ref: ref_t;
  end;

  unit_rec_t: record
    state: unit_state_t;
    ctx: ctx_t;
    pos: pos_t;
    status: status_t;
  end;

  job_t: record
    phase: phase_t;
    peak: peak_t;
    reserve: pages_t;
    count: count_t;
    ended: boolean;
    kill: boolean;
    shadow: pos_t;     -- handle producer in program order
  end;

-- STATE

var
  job: array [ctx_t] of job_t;
  ent: array [ctx_t] of array [pos_t] of entry_t;
  cur: array [ctx_t] of vid_t;
  wip: array [ctx_t] of vid_t;
  ver: array [vid_t] of version_t;
  owner: array [page_t] of owner_t;
  free_list: array [0 .. PAGES - 1] of page_t;
  free_count: pages_t;
  vid_list: array [0 .. VERSIONS - 1] of vid_t;
  vid_count: vcount_t;
  release_list: array [0 .. VERSIONS - 1] of vid_t;
  release_count: vcount_t;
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
          return true;
        endif;
        if writes(ent[c][i].op) & writes(ent[c][j].op) then
          return true;
        endif;
        if writes(ent[c][i].op) & reads(ent[c][j].op)
           & (ent[c][j].state = E_WAIT | ent[c][j].state = E_BIND) then
          return true;
        endif;
      endif;
    endif;
  endfor;
  return false;
end;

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

-- TABLE PIPELINE

procedure read_stage(var t2: stage_t);
begin
  undefine t2;
  if isundefined(t1.kind) then
    return;
  endif;
  t2.kind := t1.kind;
  t2.ctx := t1.ctx;
  if !isundefined(t1.pos) then
    t2.pos := t1.pos;
  endif;
  if !isundefined(cur[t1.ctx]) then
    t2.cur := cur[t1.ctx];
    t2.cur_ref := ver[cur[t1.ctx]].ref;
  endif;
  if !isundefined(wip[t1.ctx]) then
    t2.wip := wip[t1.ctx];
  endif;
  switch t1.kind
  case T_BIND:
    if allocates(ent[t1.ctx][t1.pos].op) then
      if vid_count = 0 then
        error "version list empty at bind";
      endif;
      t2.new := vid_list[0];
      pop_vid();
    endif;
  case T_RETIRE:
    if reads(ent[t1.ctx][t1.pos].op) then
      t2.src := ent[t1.ctx][t1.pos].src;
      t2.src_ref := ver[ent[t1.ctx][t1.pos].src].ref;
    endif;
    if allocates(ent[t1.ctx][t1.pos].op) then
      t2.new := ent[t1.ctx][t1.pos].dst;
      t2.new_ref := ver[ent[t1.ctx][t1.pos].dst].ref;
    endif;
  else
  endswitch;
end;

-- Every count named by the operation is written once with the sum of its
-- deltas, taken from the value read in T1.
procedure write_count(v: vid_t; base: ref_t; delta: -3 .. 3);
begin
  if base + delta < 0 then
    error "reference count underflow";
  endif;
  ver[v].ref := base + delta;
  if base + delta = 0 then
    push_release(v);
  endif;
end;

procedure write_stage();
var c: ctx_t;
    i: pos_t;
    u: unit_t;
    d_cur: -3 .. 3;
    d_src: -3 .. 3;
    d_new: -3 .. 3;
begin
  if isundefined(t2.kind) then
    return;
  endif;
  c := t2.ctx;
  if t2.kind != T_DROP then
    i := t2.pos;
  endif;
  d_cur := 0;
  d_src := 0;
  d_new := 0;

  switch t2.kind
  case T_BIND:
    if reads(ent[c][i].op) then
      if isundefined(t2.cur) then
        error "bind of an unmapped handle";
      endif;
      if ver[t2.cur].tag != ent[c][i].want | ver[t2.cur].ctx != c then
        error "source bound to a version other than its producer";
      endif;
      assert ver[t2.cur].committed "source bound before its producer retired clean";
      ent[c][i].src := t2.cur;
      d_cur := 1;
    endif;
    if allocates(ent[c][i].op) then
      if !isundefined(t2.wip) then
        error "second version in flight on one handle";
      endif;
      if !isundefined(ver[t2.new].ctx) then
        error "version number handed out twice";
      endif;
      ver[t2.new].ctx := c;
      ver[t2.new].tag := i;
      ver[t2.new].ref := 1;
      ver[t2.new].committed := false;
      wip[c] := t2.new;
      ent[c][i].dst := t2.new;
    endif;
    if !isundefined(t2.cur) & d_cur != 0 then
      write_count(t2.cur, t2.cur_ref, d_cur);
    endif;
    u := unit_of(ent[c][i].op);
    if unit[u].state != U_BOOKED | unit[u].ctx != c | unit[u].pos != i then
      error "bind completes for an entry that holds no unit";
    endif;
    if job[c].kill then
      unit[u].state := U_IDLE;
      undefine unit[u].ctx;
      undefine unit[u].pos;
      ent[c][i].commit := false;
      ent[c][i].state := E_RETIRE_WAIT;
    else
      unit[u].state := U_RUN;
      ent[c][i].tries := 1;
      ent[c][i].state := E_RUN;
    endif;

  case T_RETIRE:
    if reads(ent[c][i].op) then
      d_src := -1;
    endif;
    if allocates(ent[c][i].op) then
      if isundefined(t2.wip) then
        error "retire of a writer with no version in flight";
      endif;
      if t2.wip != t2.new then
        error "retire of a writer whose version is not in flight";
      endif;
      undefine wip[c];
      if ent[c][i].commit then
        if isundefined(ver[t2.new].page) then
          error "commit of a version without its page";
        endif;
        ver[t2.new].committed := true;
        owner[ver[t2.new].page].committed := true;
        cur[c] := t2.new;
        if !isundefined(t2.cur) then
          d_cur := -1;
        endif;
      else
        d_new := -1;
      endif;
    endif;
    -- in-place: the source is the old current version
    if !isundefined(t2.src) & !isundefined(t2.cur) then
      if t2.src = t2.cur then
        d_cur := d_cur + d_src;
        d_src := 0;
      endif;
    endif;
    if !isundefined(t2.cur) & d_cur != 0 then
      write_count(t2.cur, t2.cur_ref, d_cur);
    endif;
    if !isundefined(t2.src) & d_src != 0 then
      write_count(t2.src, t2.src_ref, d_src);
    endif;
    if !isundefined(t2.new) & d_new != 0 then
      write_count(t2.new, t2.new_ref, d_new);
    endif;
    undefine ent[c][i];
    ent[c][i].state := E_RETIRED;

  case T_FREE:
    if isundefined(t2.cur) then
      error "FREE of an unmapped handle";
    endif;
    undefine cur[c];
    write_count(t2.cur, t2.cur_ref, -1);
    undefine ent[c][i];
    ent[c][i].state := E_RETIRED;

  case T_DROP:
    if !isundefined(t2.wip) then
      error "mapping dropped with a version in flight";
    endif;
    if !isundefined(t2.cur) then
      undefine cur[c];
      write_count(t2.cur, t2.cur_ref, -1);
    endif;
    job[c].phase := J_RELEASE;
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
  endif;
  undefine ver[v];
  push_vid(v);
  job[c].reserve := job[c].reserve + 1;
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
    if isundefined(ver[ent[c][i].src].ctx) then
      error "source released while being read";
    endif;
    if ver[ent[c][i].src].ctx != c | ver[ent[c][i].src].tag != ent[c][i].want then
      error "source version reused while being read";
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
  if !unit_needs_page(u) | job[unit[u].ctx].kill then
    return;
  endif;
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
    ent[c][i].state := E_RETIRE_WAIT;
    return;
  endif;
  switch s
  case ST_CLEAN:
    ent[c][i].commit := true;
    ent[c][i].state := E_RETIRE_WAIT;
  case ST_RESIDUE:
    if ent[c][i].tries = 1 then
      ent[c][i].state := E_RETRY;
    else
      job[c].kill := true;
      ent[c][i].commit := false;
      ent[c][i].state := E_RETIRE_WAIT;
    endif;
  case ST_UNCORRECTABLE:
    job[c].kill := true;
    ent[c][i].commit := false;
    ent[c][i].state := E_RETIRE_WAIT;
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
  if allocates(op) then
    return !older_writer_waiting(c, i) & job[c].reserve >= 1;
  endif;
  return true;
end;

function quota_fault(c: ctx_t; i: pos_t): boolean;
begin
  return i < job[c].count & !job[c].kill
         & ent[c][i].state = E_WAIT & allocates(ent[c][i].op)
         & !older_writer_waiting(c, i) & job[c].reserve = 0
         & oldest_unretired(c, i) & !release_holds(c) & !table_holds(c);
end;

function reissue_ready(c: ctx_t; i: pos_t): boolean;
begin
  return i < job[c].count & !job[c].kill & ent[c][i].state = E_RETRY
         & unit[unit_of(ent[c][i].op)].state = U_IDLE;
end;

procedure reissue(c: ctx_t; i: pos_t);
var u: unit_t;
begin
  u := unit_of(ent[c][i].op);
  if reads(ent[c][i].op) then
    if isundefined(ver[ent[c][i].src].ctx) then
      error "reissue source no longer held";
    endif;
    assert ver[ent[c][i].src].ctx = c & ver[ent[c][i].src].tag = ent[c][i].want
      "reissue reads another version";
  endif;
  if allocates(ent[c][i].op) then
    assert wip[c] = ent[c][i].dst & ver[ent[c][i].dst].tag = i
      "reissue writes another version";
    assert !isundefined(ver[ent[c][i].dst].page) "reissue lost its destination page";
  endif;
  unit[u].state := U_RUN;
  unit[u].ctx := c;
  unit[u].pos := i;
  ent[c][i].tries := 2;
  ent[c][i].state := E_RUN;
end;

procedure start_table(var t1: stage_t; kind: table_op_t; c: ctx_t; i: pos_t);
begin
  t1.kind := kind;
  t1.ctx := c;
  if kind != T_DROP then
    t1.pos := i;
  endif;
end;

-- Issue for one context, oldest entry first. Returns true if a table slot
-- was used.
function issue_from(c: ctx_t; slot_free: boolean; var next1: stage_t): boolean;
var u: unit_t;
begin
  for i: pos_t do
    if reissue_ready(c, i) then
      reissue(c, i);
      return false;
    endif;
    if ready(c, i) then
      switch ent[c][i].op
      case OP_FENCE:
        undefine ent[c][i];
        ent[c][i].state := E_RETIRED;
        return false;
      case OP_FREE:
        if slot_free then
          ent[c][i].state := E_RETIRE;
          start_table(next1, T_FREE, c, i);
          return true;
        endif;
        return false;
      else
        if slot_free then
          u := unit_of(ent[c][i].op);
          unit[u].state := U_BOOKED;
          unit[u].ctx := c;
          unit[u].pos := i;
          if allocates(ent[c][i].op) then
            job[c].reserve := job[c].reserve - 1;
          endif;
          undefine ent[c][i].peak;
          ent[c][i].state := E_BIND;
          start_table(next1, T_BIND, c, i);
          return true;
        endif;
        return false;
      endswitch;
    endif;
    if quota_fault(c, i) then
      assert ent[c][i].peak > job[c].peak "quota fault on a job within its declared peak";
      job[c].kill := true;
      return false;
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
  i := job[c].count;
  ent[c][i].op := op;
  ent[c][i].state := E_WAIT;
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
    undefine job[c].peak;
    undefine job[c].reserve;
    job[c].count := 0;
    job[c].ended := false;
    job[c].kill := false;
    undefine job[c].shadow;
    undefine cur[c];
    undefine wip[c];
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

procedure take_one_completion(first: ctx_t);
begin
  if unit[0].state = U_REPORT & unit[1].state = U_REPORT then
    if unit[1].ctx = first & unit[0].ctx != first then
      take_completion(1);
    else
      take_completion(0);
    endif;
  elsif unit[0].state = U_REPORT then
    take_completion(0);
  elsif unit[1].state = U_REPORT then
    take_completion(1);
  endif;
end;

-- A context closes once its last entry has retired and no unit or table
-- operation still holds its work.
function may_close(c: ctx_t): boolean;
begin
  return job[c].phase = J_ACTIVE & (job[c].ended | job[c].kill)
         & all_retired(c) & !unit_holds(c) & !table_holds(c);
end;

function retire_waiting(c: ctx_t): boolean;
begin
  for i: pos_t do
    if i < job[c].count then
      if ent[c][i].state = E_RETIRE_WAIT then
        return true;
      endif;
    endif;
  endfor;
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
  var slot_free: boolean;
      second: ctx_t;
      rc: ctx_t;
      next1: stage_t;
      next2: stage_t;
      killed: array [ctx_t] of boolean;
      running: array [unit_t] of boolean;
  begin
    for c: ctx_t do
      killed[c] := job[c].kill;
      if c != first then
        second := c;
      endif;
    endfor;
    for u: unit_t do
      running[u] := unit[u].state = U_RUN;
    endfor;

    -- scoreboard decisions on registered state

    -- retire requests win the table slot
    undefine next1;
    slot_free := true;
    if retire_waiting(first) then
      rc := first;
    elsif retire_waiting(second) then
      rc := second;
    else
      undefine rc;
    endif;
    if !isundefined(rc) then
      for i: pos_t do
        if slot_free & i < job[rc].count then
          if ent[rc][i].state = E_RETIRE_WAIT then
            ent[rc][i].state := E_RETIRE;
            start_table(next1, T_RETIRE, rc, i);
            slot_free := false;
          endif;
        endif;
      endfor;
    endif;

    -- issue
    if issue_from(first, slot_free, next1) then
      slot_free := false;
    endif;
    if issue_from(second, slot_free, next1) then
      slot_free := false;
    endif;

    -- job end and fault close
    if slot_free & may_close(first) then
      job[first].phase := J_DROP;
      start_table(next1, T_DROP, first, 0);
      slot_free := false;
    elsif slot_free & may_close(second) then
      job[second].phase := J_DROP;
      start_table(next1, T_DROP, second, 0);
      slot_free := false;
    endif;

    take_one_completion(first);

    -- units, release engine, table pipeline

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

    release_step();

    -- T1 reads what T2 writes in the same cycle.
    write_stage();
    read_stage(next2);
    t1 := next1;
    t2 := next2;

    for c: ctx_t do
      if job[c].phase = J_RELEASE & versions_of(c) = 0 then
        assert job[c].reserve = job[c].peak "reservation not returned in full";
        pool := pool + job[c].peak;
        job[c].phase := J_DONE;
        undefine job[c].peak;
        undefine job[c].reserve;
        job[c].ended := false;
        job[c].kill := false;
        job[c].count := 0;
        for i: pos_t do
          undefine ent[c][i];
        endfor;
      endif;
    endfor;

    -- kill drops waiting entries and discards retries
    for c: ctx_t do
      if killed[c] & job[c].phase = J_ACTIVE then
        for i: pos_t do
          if i < job[c].count then
            if ent[c][i].state = E_WAIT then
              undefine ent[c][i];
              ent[c][i].state := E_RETIRED;
            elsif ent[c][i].state = E_RETRY then
              ent[c][i].commit := false;
              ent[c][i].state := E_RETIRE_WAIT;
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

invariant "reservations not backed by free pages"
  free_count >= pool;

invariant "version released before its last reader"
  forall c: ctx_t do
    forall i: pos_t do
      i < job[c].count & !job[c].kill & job[c].phase = J_ACTIVE
      -> (!isundefined(ent[c][i].state)
          -> ((ent[c][i].state = E_WAIT | ent[c][i].state = E_BIND
               | ent[c][i].state = E_RUN | ent[c][i].state = E_RETRY)
              & reads(ent[c][i].op)
              -> (retired(c, ent[c][i].want)
                  -> exists v: vid_t do
                       !isundefined(ver[v].ctx)
                       & ver[v].ctx = c & ver[v].tag = ent[c][i].want & ver[v].ref > 0
                     endexists)))
    endforall
  endforall;
