// Context fault queue in arrival order and the kill handshake, one context at a time.
`include "lmf_defs.vh"
`include "lmf_rel_defs.vh"

module lmf_rel_kill #(
    parameter EVENTS = 5
) (
    input wire clk,
    input wire rst_n,

    input wire [             EVENTS-1:0] evt_valid,     // lower index wins within a context
    input wire [  EVENTS*`LMF_CTX_W-1:0] evt_ctx,
    input wire [EVENTS*`LMF_FAULT_W-1:0] evt_code,
    input wire [          `LMF_CTXS-1:0] wdog_expired,  // after every event input
    input wire                           clear_valid,
    input wire [         `LMF_CTX_W-1:0] clear_ctx,

    output wire                           kill_valid,
    output wire [         `LMF_CTX_W-1:0] kill_ctx,
    output wire [       `LMF_FAULT_W-1:0] kill_code,
    input  wire [`LMF_REL_KILL_UNITS-1:0] kill_ack_units,
    output wire                           kill_done,
    output wire [          `LMF_CTXS-1:0] fault_wait       // queued or under kill
);

  localparam CTXS = `LMF_CTXS;
  localparam CTX_W = `LMF_CTX_W;
  localparam FAULT_W = `LMF_FAULT_W;
  localparam UNITS = `LMF_REL_KILL_UNITS;

  reg  [        CTXS-1:0] down_reg;  // queued, being killed, or killed and not yet cleared
  reg  [        CTXS-1:0] dead_reg;  // kill_done sent, waiting for FAULT_CLEAR
  reg  [        CTXS-1:0] pend_reg;  // queued, kill not started
  reg  [CTXS*FAULT_W-1:0] code_reg;
  wire [   CTXS*CTXS-1:0] older;  // bit i*CTXS+j: i was queued before j
  wire [        CTXS-1:0] hit;
  wire [        CTXS-1:0] queue;
  wire [        CTXS-1:0] freed;
  wire [        CTXS-1:0] oldest;

  reg                     kill_valid_reg;
  reg  [       CTX_W-1:0] kill_ctx_reg;
  reg  [     FAULT_W-1:0] kill_code_reg;
  reg                     kill_done_reg;
  reg  [       UNITS-1:0] ack_units_reg;
  reg                     ack_live_reg;  // ack_units_reg was sampled under a kill
  wire                    ack_all;
  wire                    start;
  reg  [       CTX_W-1:0] oldest_ctx;
  reg  [     FAULT_W-1:0] oldest_code;

  assign queue   = hit & ~down_reg;
  assign ack_all = ack_live_reg && (&ack_units_reg);
  assign start   = !kill_valid_reg && (|pend_reg);

  // PER CONTEXT
  genvar c;
  genvar d;
  generate
    for (c = 0; c < CTXS; c = c + 1) begin : g_ctx
      localparam [CTX_W-1:0] CTX_INDEX = c;
      reg     [FAULT_W-1:0] code;
      reg                   found;
      integer               e;
      wire    [   CTXS-1:0] older_column;

      always @* begin
        found = wdog_expired[c];
        code  = `LMF_FAULT_WATCHDOG;
        for (e = EVENTS - 1; e >= 0; e = e - 1) begin
          if (evt_valid[e] && (evt_ctx[e*CTX_W+:CTX_W] == CTX_INDEX)) begin
            found = 1'b1;
            code  = evt_code[e*FAULT_W+:FAULT_W];
          end
        end
      end

      assign hit[c]   = found;
      assign freed[c] = clear_valid && (clear_ctx == CTX_INDEX) && dead_reg[c];

      always @(posedge clk) begin
        if (!rst_n) begin
          down_reg[c] <= 1'b0;
          dead_reg[c] <= 1'b0;
          pend_reg[c] <= 1'b0;
        end else begin
          if (queue[c]) down_reg[c] <= 1'b1;
          else if (freed[c]) down_reg[c] <= 1'b0;

          if (kill_valid_reg && ack_all && (kill_ctx_reg == CTX_INDEX)) dead_reg[c] <= 1'b1;
          else if (freed[c]) dead_reg[c] <= 1'b0;

          if (queue[c]) pend_reg[c] <= 1'b1;
          else if (start && oldest[c]) pend_reg[c] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (queue[c]) code_reg[c*FAULT_W+:FAULT_W] <= code;
      end

      // AGE MATRIX
      for (d = 0; d < CTXS; d = d + 1) begin : g_pair
        assign older_column[d] = older[d*CTXS+c];
        if (d != c) begin : g_other
          reg before_reg;

          always @(posedge clk) begin
            if (!rst_n) begin
              before_reg <= 1'b0;
            end else if (queue[c] && queue[d]) begin
              before_reg <= (c < d);
            end else if (queue[c]) begin
              before_reg <= 1'b0;
            end else if (queue[d]) begin
              before_reg <= 1'b1;
            end
          end

          assign older[c*CTXS+d] = before_reg;
        end else begin : g_self
          assign older[c*CTXS+d] = 1'b0;
        end
      end

      assign oldest[c] = pend_reg[c] && !(|(pend_reg & older_column));
    end
  endgenerate

  // PICK
  integer p;
  always @* begin
    oldest_ctx  = {CTX_W{1'b0}};
    oldest_code = {FAULT_W{1'b0}};
    for (p = 0; p < CTXS; p = p + 1) begin
      if (oldest[p]) begin
        oldest_ctx  = p[CTX_W-1:0];
        oldest_code = code_reg[p*FAULT_W+:FAULT_W];
      end
    end
  end

  // HANDSHAKE
  // An acknowledge is taken only when it was sampled with kill_valid high, so a unit that still
  // shows the previous kill's acknowledge in the first cycle of the next one is not counted.
  always @(posedge clk) begin
    if (!rst_n) begin
      kill_valid_reg <= 1'b0;
      kill_ctx_reg   <= {CTX_W{1'b0}};
      kill_code_reg  <= `LMF_FAULT_NONE;
      kill_done_reg  <= 1'b0;
      ack_units_reg  <= {UNITS{1'b0}};
      ack_live_reg   <= 1'b0;
    end else begin
      ack_units_reg <= kill_ack_units;
      ack_live_reg  <= kill_valid_reg;
      kill_done_reg <= kill_valid_reg && ack_all;
      if (start) begin
        kill_valid_reg <= 1'b1;
        kill_ctx_reg   <= oldest_ctx;
        kill_code_reg  <= oldest_code;
      end else if (kill_valid_reg && ack_all) begin
        kill_valid_reg <= 1'b0;
      end
    end
  end

  assign kill_valid = rst_n && kill_valid_reg;
  assign kill_ctx   = kill_ctx_reg;
  assign kill_code  = kill_code_reg;
  assign kill_done  = rst_n && kill_done_reg;
  assign fault_wait = down_reg & ~dead_reg;

endmodule
