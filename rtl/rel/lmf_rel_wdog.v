// Per-context job watchdogs.
`include "lmf_defs.vh"

module lmf_rel_wdog (
    input wire clk,
    input wire rst_n,

    input wire [   `LMF_CTXS-1:0] job_active,
    input wire [`LMF_CTXS*32-1:0] wdog_budget,
    input wire [            31:0] now,

    output wire [ `LMF_CTXS-1:0] expired,    // one cycle per expiry
    output wire                  log_valid,
    input  wire                  log_ready,
    output wire [`LMF_CTX_W-1:0] log_ctx,
    output wire [          31:0] log_time
);

  localparam CTXS = `LMF_CTXS;
  localparam CTX_W = `LMF_CTX_W;
  localparam COUNT_W = 32;
  localparam [COUNT_W-1:0] COUNT_ZERO = {COUNT_W{1'b0}};
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [CTXS-1:0] CTXS_ONE = 1;

  reg  [        CTXS-1:0] expired_reg;
  reg  [        CTXS-1:0] log_pend_reg;
  wire [CTXS*COUNT_W-1:0] remaining;
  wire [        CTXS-1:0] log_grant;
  wire [        CTXS-1:0] log_take;

  // COUNTERS
  // The budget is taken from the port in the cycle after job_active rises. After an expiry the
  // counter holds the expiry cycle, which the log entry takes as its time.
  genvar c;
  generate
    for (c = 0; c < CTXS; c = c + 1) begin : g_ctx
      reg                active_reg;
      reg                run_reg;
      reg                armed_reg;
      reg  [COUNT_W-1:0] remaining_reg;
      wire               start;
      wire               running;
      wire [COUNT_W-1:0] value;
      wire               expire;

      assign start = active_reg && !run_reg;
      assign running = start ? (wdog_budget[c*COUNT_W+:COUNT_W] != COUNT_ZERO) : (armed_reg && active_reg);
      assign value = start ? wdog_budget[c*COUNT_W+:COUNT_W] : remaining_reg;
      assign expire = running && (value == COUNT_ONE);

      always @(posedge clk) begin
        if (!rst_n) begin
          active_reg      <= 1'b0;
          run_reg         <= 1'b0;
          armed_reg       <= 1'b0;
          remaining_reg   <= COUNT_ZERO;
          expired_reg[c]  <= 1'b0;
          log_pend_reg[c] <= 1'b0;
        end else begin
          active_reg     <= job_active[c];
          run_reg        <= active_reg;
          armed_reg      <= running && !expire;
          expired_reg[c] <= expire;
          if (expire) begin
            remaining_reg <= now;
          end else if (running) begin
            remaining_reg <= value - COUNT_ONE;
          end
          if (expire) log_pend_reg[c] <= 1'b1;
          else if (log_take[c]) log_pend_reg[c] <= 1'b0;
        end
      end

      assign remaining[c*COUNT_W+:COUNT_W] = remaining_reg;
    end
  endgenerate

  // LOG HAND-OFF
  reg [CTX_W-1:0] grant_ctx;
  reg [COUNT_W-1:0] grant_time;
  integer p;

  assign log_grant = log_pend_reg & (~log_pend_reg + CTXS_ONE);
  assign log_take  = log_ready ? log_grant : {CTXS{1'b0}};

  always @* begin
    grant_ctx  = {CTX_W{1'b0}};
    grant_time = COUNT_ZERO;
    for (p = 0; p < CTXS; p = p + 1) begin
      if (log_grant[p]) begin
        grant_ctx  = p[CTX_W-1:0];
        grant_time = remaining[p*COUNT_W+:COUNT_W];
      end
    end
  end

  assign expired   = expired_reg;
  assign log_valid = |log_pend_reg;
  assign log_ctx   = grant_ctx;
  assign log_time  = grant_time;

endmodule
