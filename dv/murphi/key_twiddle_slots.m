-- CONSTANTS

const
  CTXS: 2;
  TAGS: 2;           -- table address, length, prime and degree
  SLOTS: 2;          -- twiddle slots
  OWNERS: 2;         -- NTT operation slots
  BEATS: 1;          -- one burst of one beat per table
  OPS: 3;            -- NTT operations over the run
  KILLS: 1;
  ERRORS: 1;
  INVALS: 1;
  UNCORRECTABLE: 1;
  BURSTS: OPS * BEATS;   -- one fill per operation at most

-- TYPES

type
  ctx_t: scalarset(CTXS);
  tag_t: 0 .. TAGS - 1;
  slot_t: 0 .. SLOTS - 1;
  owner_t: 0 .. OWNERS - 1;
  beat_t: 0 .. BEATS;
  flight_t: 0 .. BURSTS;
  burst_index_t: 0 .. BURSTS - 1;
  bind_t: 0 .. OWNERS;
  cbind_t: 0 .. 3;   -- two bits per context in the RTL

  slot_state_t: enum { T_FREE, T_FILL, T_READY };
  ntt_phase_t: enum { N_QUEUED, N_READING, N_DRAINING };

  slot_rec_t: record
    state: slot_state_t;
    live: boolean;
    err: boolean;
    binds: bind_t;
    cbinds: array [ctx_t] of cbind_t;
    users: array [ctx_t] of boolean;
    tag: tag_t;
    issued: beat_t;
    landed: beat_t;
    epoch: boolean;    -- flips at every fill start
    stale: boolean;    -- invalidated or read uncorrectable since its fill started
  end;

  burst_t: record
    slot: slot_t;
    epoch: boolean;
    dead: boolean;     -- marked in the ID table when its fill is abandoned
  end;

  request_t: record
    ctx: ctx_t;
    tag: tag_t;
  end;

  -- NTT operation slot. The binding is recorded when the streamer attaches
  -- it, one cycle before the NTT unit sees the answer.
  op_rec_t: record
    ctx: ctx_t;
    tag: tag_t;
    phase: ntt_phase_t;
    killed: boolean;
    sent: boolean;
    got: boolean;
    bad: boolean;      -- bus error or uncorrectable table word
    read: boolean;     -- took its twiddles
    bound: boolean;
    slot: slot_t;
    epoch: boolean;
  end;

  release_t: record
    slot: slot_t;
    ctx: ctx_t;
  end;

  beat_in_t: record
    index: burst_index_t;
    err: boolean;
  end;

  -- A beat is looked up in the ID table in one cycle and reaches the slot in
  -- the next.
  beat_reg_t: record
    slot: slot_t;
    epoch: boolean;
    dead: boolean;
    err: boolean;
  end;

-- STATE

var
  slot: array [slot_t] of slot_rec_t;
  bursts: array [burst_index_t] of burst_t;
  burst_count: flight_t;
  stream_req: request_t;                  -- request register of the streamer
  answer: slot_t;                         -- registered answer
  op: array [owner_t] of op_rec_t;
  head: owner_t;
  ntt_req: owner_t;                       -- request register of the NTT unit
  order: array [0 .. OWNERS - 1] of owner_t;
  order_count: 0 .. OWNERS;
  release: release_t;
  kill_ctx: ctx_t;                        -- kill level of one context
  beat_in: beat_in_t;                     -- key master beat for the next cycle
  beat_reg: beat_reg_t;                   -- beat looked up, applied in this cycle
  inval_in: boolean;
  uncorr_in: boolean;
  ops_left: 0 .. OPS;
  kills_left: 0 .. KILLS;
  errors_left: 0 .. ERRORS;
  invals_left: 0 .. INVALS;
  uncorr_left: 0 .. UNCORRECTABLE;
  resting: boolean;

-- HELPERS

function killing(c: ctx_t): boolean;
begin
  if isundefined(kill_ctx) then
    return false;
  endif;
  return kill_ctx = c;
end;

function holds_killed(c: ctx_t): boolean;
begin
  for k: owner_t do
    if !isundefined(op[k].ctx) then
      if op[k].ctx = c then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

procedure push_burst(s: slot_t);
begin
  bursts[burst_count].slot := s;
  bursts[burst_count].epoch := slot[s].epoch;
  bursts[burst_count].dead := false;
  burst_count := burst_count + 1;
end;

procedure pop_burst(k: burst_index_t);
begin
  for m: 0 .. BURSTS - 2 do
    if m >= k then
      if isundefined(bursts[m + 1].slot) then
        undefine bursts[m];
      else
        bursts[m] := bursts[m + 1];
      endif;
    endif;
  endfor;
  undefine bursts[BURSTS - 1];
  burst_count := burst_count - 1;
end;

function table_ok(k: owner_t): boolean;
begin
  if !op[k].got then
    return false;
  endif;
  return slot[op[k].slot].state = T_READY & !slot[op[k].slot].err;
end;

function table_bad(k: owner_t): boolean;
begin
  if !op[k].got then
    return false;
  endif;
  return slot[op[k].slot].err;
end;

function wants_request(k: owner_t): boolean;
begin
  if isundefined(op[k].ctx) then
    return false;
  endif;
  return !op[k].sent & !op[k].killed;
end;

procedure clear_slot(s: slot_t);
begin
  slot[s].state := T_FREE;
  slot[s].live := false;
  undefine slot[s].tag;
  undefine slot[s].issued;
  undefine slot[s].landed;
end;

-- An abandoned fill frees its slot at once, and its bursts on the bus are
-- marked dead, the one sent in this cycle included.
procedure drop_fill(s: slot_t);
begin
  clear_slot(s);
  for k: burst_index_t do
    if !isundefined(bursts[k].slot) then
      if bursts[k].slot = s then
        bursts[k].dead := true;
      endif;
    endif;
  endfor;
end;

-- START

startstate
begin
  for s: slot_t do
    slot[s].state := T_FREE;
    slot[s].live := false;
    slot[s].err := false;
    slot[s].binds := 0;
    for c: ctx_t do
      slot[s].cbinds[c] := 0;
      slot[s].users[c] := false;
    endfor;
    undefine slot[s].tag;
    undefine slot[s].issued;
    undefine slot[s].landed;
    slot[s].epoch := false;
    slot[s].stale := false;
  endfor;
  for k: burst_index_t do
    undefine bursts[k];
  endfor;
  burst_count := 0;
  undefine stream_req;
  undefine answer;
  for k: owner_t do
    undefine op[k];
  endfor;
  head := 0;
  undefine ntt_req;
  for k: 0 .. OWNERS - 1 do
    undefine order[k];
  endfor;
  order_count := 0;
  undefine release;
  undefine kill_ctx;
  undefine beat_in;
  undefine beat_reg;
  inval_in := false;
  uncorr_in := false;
  ops_left := OPS;
  kills_left := KILLS;
  errors_left := ERRORS;
  invals_left := INVALS;
  uncorr_left := UNCORRECTABLE;
  resting := false;
end;

-- INPUTS
-- Each is set by its own rule before the cycle that takes it.

ruleset k: burst_index_t; e: boolean do
  rule "key beat"
    isundefined(beat_in.index) & k < burst_count & (!e | errors_left > 0)
  ==>
  begin
    beat_in.index := k;
    beat_in.err := e;
    if e then
      errors_left := errors_left - 1;
    endif;
  end;
end;

rule "table invalidate"
  !inval_in & invals_left > 0
==>
begin
  inval_in := true;
  invals_left := invals_left - 1;
end;

rule "uncorrectable table word"
  !uncorr_in & uncorr_left > 0
==>
begin
  uncorr_in := true;
  uncorr_left := uncorr_left - 1;
end;

-- The host raises one kill at a time and clears it once the NTT unit holds
-- no operation of the context.
ruleset c: ctx_t do
  rule "kill"
    isundefined(kill_ctx) & kills_left > 0
  ==>
  begin
    kill_ctx := c;
    kills_left := kills_left - 1;
  end;
end;

rule "kill cleared"
  !isundefined(kill_ctx) & !holds_killed(kill_ctx)
==>
begin
  undefine kill_ctx;
end;

-- CLOCK

function all_done(): boolean;
begin
  return ops_left = 0 & burst_count = 0 & isundefined(beat_reg.slot)
         & isundefined(stream_req.ctx)
         & isundefined(answer) & isundefined(release.ctx)
         & forall k: owner_t do isundefined(op[k].ctx) endforall;
end;

ruleset c: ctx_t; t: tag_t; arrive: boolean do
  rule "cycle"
    !all_done() & (!arrive | ops_left > 0)
  ==>
  var rel: release_t;
      ans: slot_t;
      next_req: request_t;
      next_release: release_t;
      hit: array [slot_t] of boolean;
      open: array [slot_t] of boolean;
      kill_hit: array [owner_t] of boolean;
      any_hit: boolean;
      any_open: boolean;
      decide: boolean;
      killed_req: boolean;
      start_fill: boolean;
      pick: slot_t;
      binds_next: array [slot_t] of bind_t;
      cbinds_next: array [slot_t] of array [ctx_t] of cbind_t;
      users_next: array [slot_t] of array [ctx_t] of boolean;
      beat: boolean;
      beat_slot: slot_t;
      beat_err: boolean;
      beat_epoch: boolean;
      beat_dead: boolean;
      want: slot_t;
      owner: owner_t;
      found: boolean;
      done: boolean;
      done_owner: owner_t;
      starter: owner_t;
      reading: boolean;
      uncorr_slot: slot_t;
      n: bind_t;
      new_owner: owner_t;
      accept: boolean;
  begin
    -- registered inputs
    undefine rel;
    if !isundefined(release.ctx) then
      rel := release;
    endif;
    undefine ans;
    if !isundefined(answer) then
      ans := answer;
    endif;
    undefine next_req;
    if !isundefined(stream_req.ctx) then
      next_req := stream_req;
    endif;

    -- NTT UNIT: KILL
    for k: owner_t do
      kill_hit[k] := false;
      if !isundefined(op[k].ctx) then
        kill_hit[k] := killing(op[k].ctx);
      endif;
    endfor;

    -- NTT UNIT: READ, one operation at a time, the older first
    reading := false;
    undefine uncorr_slot;
    for k: owner_t do
      if !isundefined(op[k].ctx) then
        if op[k].phase = N_READING then
          reading := true;
          if uncorr_in then
            op[k].bad := true;
            uncorr_slot := op[k].slot;
          endif;
          op[k].phase := N_DRAINING;
        endif;
      endif;
    endfor;
    uncorr_in := false;
    undefine starter;
    if !reading then
      if !isundefined(op[head].ctx) then
        if op[head].phase = N_QUEUED then
          starter := head;
        endif;
      endif;
      if isundefined(starter) then
        starter := 1 - head;
      endif;
      if !isundefined(op[starter].ctx) then
        if op[starter].phase = N_QUEUED & !op[starter].killed & table_ok(starter) then
          assert slot[op[starter].slot].tag = op[starter].tag "twiddles read from another table";
          assert slot[op[starter].slot].epoch = op[starter].epoch
            "twiddles read from a later fill of the slot";
          assert slot[op[starter].slot].landed = BEATS "twiddles read before the fill completed";
          op[starter].read := true;
          op[starter].phase := N_READING;
        endif;
      endif;
    endif;
    for k: owner_t do
      if !isundefined(op[k].ctx) then
        if op[k].phase = N_QUEUED then
          if op[k].killed then
            op[k].phase := N_DRAINING;
          elsif table_bad(k) then
            op[k].phase := N_DRAINING;
            op[k].bad := true;
          endif;
        endif;
      endif;
    endfor;

    -- NTT UNIT: COMPLETION AND RELEASE
    undefine next_release;
    done := false;
    for m: 0 .. 1 do
      if !done then
        if m = 0 then
          done_owner := head;
        else
          done_owner := 1 - head;
        endif;
        if !isundefined(op[done_owner].ctx) then
          if op[done_owner].phase = N_DRAINING & (!op[done_owner].sent | op[done_owner].got) then
            if isundefined(ntt_req) then
              done := true;
            elsif ntt_req != done_owner then
              done := true;
            endif;
          endif;
        endif;
      endif;
    endfor;
    if done then
      if !op[done_owner].killed & !op[done_owner].bad then
        assert op[done_owner].read "operation completed clean without its twiddles";
      endif;
      if op[done_owner].got then
        next_release.slot := op[done_owner].slot;
        next_release.ctx := op[done_owner].ctx;
      endif;
      undefine op[done_owner];
      kill_hit[done_owner] := false;
      if done_owner = head then
        head := 1 - head;
      endif;
    endif;

    -- NTT UNIT: REQUESTS IN ACCEPTANCE ORDER
    if !isundefined(ntt_req) then
      if isundefined(stream_req.ctx) then
        next_req.ctx := op[ntt_req].ctx;
        next_req.tag := op[ntt_req].tag;
        op[ntt_req].sent := true;
        order[order_count] := ntt_req;
        order_count := order_count + 1;
        undefine ntt_req;
      endif;
    else
      if wants_request(head) then
        ntt_req := head;
      elsif wants_request(1 - head) then
        ntt_req := 1 - head;
      endif;
    endif;

    -- NTT UNIT: ANSWER FROM THE LAST CYCLE
    if !isundefined(ans) then
      owner := order[0];
      assert op[owner].bound & op[owner].slot = ans "answer for another operation";
      op[owner].got := true;
      for k: 0 .. OWNERS - 2 do
        if isundefined(order[k + 1]) then
          undefine order[k];
        else
          order[k] := order[k + 1];
        endif;
      endfor;
      undefine order[OWNERS - 1];
      order_count := order_count - 1;
    endif;

    -- STREAMER: MATCH AND CHOICE
    any_hit := false;
    any_open := false;
    undefine pick;
    for s: slot_t do
      hit[s] := false;
      if !isundefined(stream_req.ctx) then
        hit[s] := slot[s].live & (slot[s].state = T_FILL | slot[s].state = T_READY)
                  & slot[s].tag = stream_req.tag;
      endif;
      open[s] := slot[s].state = T_FREE & slot[s].binds = 0;
      any_hit := any_hit | hit[s];
      any_open := any_open | open[s];
    endfor;
    killed_req := false;
    if !isundefined(stream_req.ctx) then
      killed_req := killing(stream_req.ctx);
    endif;
    decide := !isundefined(stream_req.ctx) & (any_hit | killed_req | any_open);
    if decide then
      if any_hit then
        if hit[0] then pick := 0; else pick := 1; endif;
      elsif killed_req then
        pick := 0;
      else
        if open[0] then pick := 0; else pick := 1; endif;
      endif;
      undefine next_req;
    endif;
    start_fill := decide & !any_hit & !killed_req;
    if !isundefined(stream_req.ctx) & !decide then
      for s: slot_t do
        if slot[s].binds = 0 then
          error "request waits for a slot that holds no binding";
        endif;
      endfor;
    endif;

    -- STREAMER: BINDINGS
    for s: slot_t do
      n := slot[s].binds;
      for x: ctx_t do
        cbinds_next[s][x] := slot[s].cbinds[x];
        users_next[s][x] := slot[s].users[x];
      endfor;
      if decide & pick = s then
        n := n + 1;
        if cbinds_next[s][stream_req.ctx] = 3 then
          error "per-context binding count overflow";
        endif;
        cbinds_next[s][stream_req.ctx] := cbinds_next[s][stream_req.ctx] + 1;
      endif;
      if !isundefined(rel.ctx) then
        if rel.slot = s then
          if n = 0 | cbinds_next[s][rel.ctx] = 0 then
            error "release of a binding the context does not hold";
          endif;
          n := n - 1;
          cbinds_next[s][rel.ctx] := cbinds_next[s][rel.ctx] - 1;
        endif;
      endif;
      binds_next[s] := n;
      if start_fill & pick = s then
        for x: ctx_t do
          users_next[s][x] := false;
        endfor;
      endif;
      if decide & pick = s & !killed_req then
        users_next[s][stream_req.ctx] := true;
      endif;
      if !isundefined(kill_ctx) then
        users_next[s][kill_ctx] := false;
      endif;
      for x: ctx_t do
        users_next[s][x] := users_next[s][x] & cbinds_next[s][x] != 0;
      endfor;
    endfor;

    -- The operation answered is the oldest one that asked and is not bound.
    if decide then
      if any_hit then
        assert !slot[pick].stale "request bound to an invalidated table";
      endif;
      if start_fill then
        for k: owner_t do
          if !isundefined(op[k].ctx) then
            if op[k].bound & op[k].slot = pick then
              error "slot refilled while an operation is bound to it";
            endif;
          endif;
        endfor;
        if !isundefined(rel.ctx) then
          if rel.slot = pick then
            error "slot refilled while an operation is bound to it";
          endif;
        endif;
        if !isundefined(next_release.ctx) then
          if next_release.slot = pick then
            error "slot refilled while an operation is bound to it";
          endif;
        endif;
      endif;
      found := false;
      for k: 0 .. OWNERS - 1 do
        if !found & !isundefined(order[k]) then
          if !op[order[k]].bound then
            owner := order[k];
            found := true;
          endif;
        endif;
      endfor;
      if !found then
        error "answer with no operation asking";
      endif;
      op[owner].bound := true;
      op[owner].slot := pick;
      if start_fill then
        op[owner].epoch := !slot[pick].epoch;
      else
        op[owner].epoch := slot[pick].epoch;
      endif;
    endif;

    -- STREAMER: KEY MASTER
    -- A dead beat is dropped. A beat looked up in the cycle its fill was
    -- abandoned arrives live at a free slot and is ignored there.
    beat := false;
    if !isundefined(beat_reg.slot) then
      beat_slot := beat_reg.slot;
      beat_epoch := beat_reg.epoch;
      beat_dead := beat_reg.dead;
      beat_err := beat_reg.err;
      beat := !beat_dead;
    endif;
    if beat then
      if slot[beat_slot].state = T_FILL then
        if beat_epoch != slot[beat_slot].epoch then
          error "stale beat written into a new fill";
        endif;
        slot[beat_slot].landed := slot[beat_slot].landed + 1;
      endif;
    endif;
    undefine beat_reg;
    if !isundefined(beat_in.index) then
      beat_reg.slot := bursts[beat_in.index].slot;
      beat_reg.epoch := bursts[beat_in.index].epoch;
      beat_reg.dead := bursts[beat_in.index].dead;
      beat_reg.err := beat_in.err;
      pop_burst(beat_in.index);
    endif;
    undefine beat_in;

    -- one burst a cycle, the lower slot first
    undefine want;
    for s: slot_t do
      if isundefined(want) & slot[s].state = T_FILL then
        if slot[s].issued < BEATS then
          want := s;
        endif;
      endif;
    endfor;
    if !isundefined(want) then
      slot[want].issued := slot[want].issued + 1;
      push_burst(want);
    endif;

    -- STREAMER: SLOT STATE
    for s: slot_t do
      slot[s].binds := binds_next[s];
      for x: ctx_t do
        slot[s].cbinds[x] := cbinds_next[s][x];
        slot[s].users[x] := users_next[s][x];
      endfor;
      switch slot[s].state
      case T_FILL:
        if beat & beat_slot = s & beat_err then
          drop_fill(s);
          slot[s].err := true;
        elsif forall x: ctx_t do !users_next[s][x] endforall then
          drop_fill(s);
        elsif beat & beat_slot = s & slot[s].landed = BEATS then
          slot[s].state := T_READY;
        endif;
      case T_READY:
        if binds_next[s] = 0 then
          clear_slot(s);
        endif;
      else
      endswitch;
      if start_fill & pick = s then
        slot[s].state := T_FILL;
        slot[s].live := true;
        slot[s].err := false;
        slot[s].issued := 0;
        slot[s].landed := 0;
        slot[s].tag := stream_req.tag;
        slot[s].epoch := !slot[s].epoch;
        slot[s].stale := false;
      endif;
      if inval_in then
        slot[s].live := false;
        slot[s].stale := slot[s].state != T_FREE;
      endif;
    endfor;
    inval_in := false;
    if !isundefined(uncorr_slot) then
      slot[uncorr_slot].live := false;
      slot[uncorr_slot].stale := true;
    endif;

    -- REGISTERS
    for k: owner_t do
      if kill_hit[k] then
        op[k].killed := true;
      endif;
    endfor;
    undefine stream_req;
    if !isundefined(next_req.ctx) then
      stream_req := next_req;
    endif;
    undefine answer;
    if decide then
      answer := pick;
    endif;
    undefine release;
    if !isundefined(next_release.ctx) then
      release := next_release;
    endif;

    -- NTT UNIT: ACCEPT
    accept := false;
    if arrive then
      for k: owner_t do
        if !accept & isundefined(op[k].ctx) & (!done | k != done_owner) then
          accept := true;
          new_owner := k;
        endif;
      endfor;
    endif;
    if accept then
      op[new_owner].ctx := c;
      op[new_owner].tag := t;
      op[new_owner].phase := N_QUEUED;
      op[new_owner].killed := killing(c);
      op[new_owner].sent := false;
      op[new_owner].got := false;
      op[new_owner].bad := false;
      op[new_owner].read := false;
      op[new_owner].bound := false;
      ops_left := ops_left - 1;
      if isundefined(op[head].ctx) then
        head := new_owner;
      endif;
    endif;
  end;
end;

rule "rest"
  all_done()
==>
begin
  resting := !resting;
end;

-- PROPERTIES

function bound_count(s: slot_t; c: ctx_t): 0 .. OWNERS + 1;
var n: 0 .. OWNERS + 1;
begin
  n := 0;
  for k: owner_t do
    if !isundefined(op[k].ctx) then
      if op[k].bound & op[k].ctx = c & op[k].slot = s then
        n := n + 1;
      endif;
    endif;
  endfor;
  if !isundefined(release.ctx) then
    if release.slot = s & release.ctx = c then
      n := n + 1;
    endif;
  endif;
  return n;
end;

invariant "binding count and bound operations disagree"
  forall s: slot_t do
    forall c: ctx_t do
      slot[s].cbinds[c] = bound_count(s, c)
    endforall
  endforall;

function binds_of(s: slot_t): 0 .. 3 * CTXS;
var n: 0 .. 3 * CTXS;
begin
  n := 0;
  for c: ctx_t do
    n := n + slot[s].cbinds[c];
  endfor;
  return n;
end;

invariant "slot binding count is not the sum over contexts"
  forall s: slot_t do
    slot[s].binds = binds_of(s)
  endforall;

-- A fill that a live operation waits for keeps that operation's context in
-- its user set, or the fill would be dropped under it.
invariant "live binder missing from the user set"
  forall k: owner_t do
    !isundefined(op[k].ctx)
    -> (op[k].bound & !op[k].killed & !killing(op[k].ctx)
        & slot[op[k].slot].state = T_FILL & slot[op[k].slot].epoch = op[k].epoch
        -> slot[op[k].slot].users[op[k].ctx])
  endforall;

-- A slot with a table is bound, so a request waits only while both slots
-- are bound, never for the bursts of an abandoned fill.
invariant "slot with a table and no binding"
  forall s: slot_t do
    slot[s].state != T_FREE -> slot[s].binds > 0
  endforall;

invariant "user without a binding"
  forall s: slot_t do
    forall c: ctx_t do
      slot[s].users[c] -> slot[s].cbinds[c] > 0
    endforall
  endforall;
