// Kill sequencer under free fault events, clears and unit acknowledges.
`include "lmf_defs.vh"
`include "lmf_rel_defs.vh"

module lmf_rel_kill_formal #(
    parameter EVENTS = 5
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire [              EVENTS-1:0] evt_valid,
    input wire [   EVENTS*`LMF_CTX_W-1:0] evt_ctx,
    input wire [ EVENTS*`LMF_FAULT_W-1:0] evt_code,
    input wire [           `LMF_CTXS-1:0] wdog_expired,
    input wire                            clear_valid,
    input wire [          `LMF_CTX_W-1:0] clear_ctx,
    input wire [`LMF_REL_KILL_UNITS-1:0] kill_ack_units,
    input wire [          `LMF_CTX_W-1:0] free_first,  // held from reset on
    input wire [          `LMF_CTX_W-1:0] free_second
);

  localparam CTXS = `LMF_CTXS;
  localparam CTX_W = `LMF_CTX_W;

  wire             kill_valid;
  wire [CTX_W-1:0] kill_ctx;
  wire [      7:0] kill_code;
  wire             kill_done;
  wire [ CTXS-1:0] fault_wait;

  lmf_rel_kill #(
      .EVENTS(EVENTS)
  ) u_kill (
      .clk           (clk),
      .rst_n         (rst_n),
      .evt_valid     (evt_valid),
      .evt_ctx       (evt_ctx),
      .evt_code      (evt_code),
      .wdog_expired  (wdog_expired),
      .clear_valid   (clear_valid),
      .clear_ctx     (clear_ctx),
      .kill_valid    (kill_valid),
      .kill_ctx      (kill_ctx),
      .kill_code     (kill_code),
      .kill_ack_units(kill_ack_units),
      .kill_done     (kill_done),
      .fault_wait    (fault_wait)
  );

  // RESET
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  // SHADOW QUEUE
  // A context waits from its first fault until its kill starts, and is down until the clear that
  // follows its kill_done.
  reg  [CTXS-1:0] fault;
  reg  [CTXS-1:0] waiting;
  reg  [CTXS-1:0] down;
  reg  [CTXS-1:0] dead;
  reg             kill_seen;
  reg  [     1:0] acked;  // cycles of a kill with every acknowledge high
  wire            kill_rise = kill_valid && !kill_seen;
  wire            ack_every = &kill_ack_units;
  reg  [CTXS-1:0] freed;  // a clear is taken from the cycle of kill_done on
  integer c, e;

  always @* begin
    fault = wdog_expired;
    for (e = 0; e < EVENTS; e = e + 1) begin
      if (evt_valid[e]) fault[evt_ctx[e*CTX_W+:CTX_W]] = 1'b1;
    end
  end

  always @* begin
    for (c = 0; c < CTXS; c = c + 1) begin
      freed[c] = clear_valid && (clear_ctx == c) && (dead[c] || (kill_done && (kill_ctx == c)));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting   <= {CTXS{1'b0}};
      down      <= {CTXS{1'b0}};
      dead      <= {CTXS{1'b0}};
      kill_seen <= 1'b0;
      acked     <= 2'd0;
    end else begin
      kill_seen <= kill_valid;
      if (!kill_valid || !ack_every) acked <= 2'd0;
      else if (acked != 2'd3) acked <= acked + 2'd1;
      for (c = 0; c < CTXS; c = c + 1) begin
        if (fault[c] && !down[c]) begin
          waiting[c] <= 1'b1;
          down[c] <= 1'b1;
        end else if (freed[c]) begin
          down[c] <= 1'b0;
        end
        if (kill_rise && (kill_ctx == c)) waiting[c] <= 1'b0;
        if (freed[c]) dead[c] <= 1'b0;
        else if (kill_done && (kill_ctx == c)) dead[c] <= 1'b1;
      end
    end
  end

`ifdef KILL_ORDER
  // ORDER OF TWO CONTEXTS
  // Two contexts are chosen as free constants, which covers every pair. The first is ahead of the
  // second when it was waiting, and not starting its kill, when the second was queued, or when it
  // was queued in the same cycle with a lower index, as the sequencer orders ties.
  wire [CTX_W-1:0] first;
  wire [CTX_W-1:0] second;
  reg  [CTX_W-1:0] first_held;
  reg  [CTX_W-1:0] second_held;
  reg              ahead;
  wire [     CTXS-1:0] pend = u_kill.pend_reg;
  wire [CTXS*CTXS-1:0] older = u_kill.older;  // bit d*CTXS+c: d was queued before c
  wire [     CTXS-1:0] queue = u_kill.queue;
  integer d, f;

  assign first  = free_first;
  assign second = free_second;

  always @(posedge clk) begin
    first_held  <= first;
    second_held <= second;
    if (!rst_n) begin
      ahead <= 1'b0;
    end else if (queue[second] && ((waiting[first] && !(kill_rise && (kill_ctx == first))) ||
                                   (queue[first] && (first < second)))) begin
      ahead <= 1'b1;
    end else if (kill_rise && (kill_ctx == first)) begin
      ahead <= 1'b0;
    end
  end

  always @* begin
    if (started) begin
      assume (first != second);
      assume (first == first_held);
      assume (second == second_held);
    end
  end

  // INVARIANTS
  // They tie the shadow to the sequencer's queue, so that induction closes.
  always @* begin
    if (started && rst_n) begin
      assert (down == u_kill.down_reg);
      for (c = 0; c < CTXS; c = c + 1) begin
        assert (u_kill.dead_reg[c] == (dead[c] || (kill_done && (kill_ctx == c))));
        assert (waiting[c] == (pend[c] || (kill_rise && (kill_ctx == c))));
      end
      assert (kill_seen == u_kill.ack_live_reg);
      assert (kill_valid == u_kill.kill_valid_reg);
      assert (!kill_rise || !pend[kill_ctx]);
      assert ((pend & ~down) == {CTXS{1'b0}});
      assert ((dead & ~down) == {CTXS{1'b0}});
      assert ((dead & pend) == {CTXS{1'b0}});
      if (u_kill.kill_valid_reg) assert (down[kill_ctx] && !pend[kill_ctx] && !dead[kill_ctx]);
      if (u_kill.kill_done_reg) assert (down[kill_ctx] && !pend[kill_ctx] && !dead[kill_ctx]);
      // ages of pending contexts form one order
      for (c = 0; c < CTXS; c = c + 1) begin
        for (d = 0; d < CTXS; d = d + 1) begin
          if ((c != d) && pend[c] && pend[d]) assert (older[c*CTXS+d] != older[d*CTXS+c]);
          for (f = 0; f < CTXS; f = f + 1) begin
            if (pend[c] && pend[d] && pend[f] && older[c*CTXS+d] && older[d*CTXS+f]) begin
              assert (older[c*CTXS+f]);
            end
          end
        end
      end
      if (ahead) begin
        assert (waiting[first] && pend[second]);
        if (pend[first]) assert (older[first*CTXS+second] && !older[second*CTXS+first]);
      end
    end
  end
`endif

  // PROPERTIES
  // Once every unit acknowledges, kill_valid falls within two cycles and kill_done marks the fall.
  always @* begin
    if (started && rst_n) begin
      if (acked != 2'd0) assert (u_kill.ack_live_reg && (&u_kill.ack_units_reg));
      assert (acked <= 2'd2);
      if (acked == 2'd2) assert (!u_kill.kill_valid_reg);
      assert (kill_done == (kill_seen && !kill_valid));
    end
  end

`ifdef KILL_ORDER
  // Kills start only for waiting contexts and in the order their faults arrived. A context shows
  // fault_wait from the cycle after its first fault until its kill_done, its kill included.
  always @* begin
    if (started && rst_n) begin
      assert (!kill_rise || waiting[kill_ctx]);
      if (ahead) assert (!(kill_rise && (kill_ctx == second)));
      for (c = 0; c < CTXS; c = c + 1) begin
        assert (fault_wait[c] == (down[c] && !dead[c] && !(kill_done && (kill_ctx == c))));
      end
      if (kill_valid) assert (fault_wait[kill_ctx]);
    end
  end
`endif

endmodule
