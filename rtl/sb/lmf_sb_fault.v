// Context fault reports and the blocked flag of each context.
`include "lmf_defs.vh"

module lmf_sb_fault #(
    parameter SOURCES = 8
) (
    input wire clk,
    input wire rst_n,

    input wire [             SOURCES-1:0] src_valid,  // lower index first within a cycle
    input wire [  SOURCES*`LMF_CTX_W-1:0] src_ctx,
    input wire [SOURCES*`LMF_FAULT_W-1:0] src_code,
    input wire [          SOURCES*32-1:0] src_info,
    input wire [           `LMF_CTXS-1:0] unblock,

    output wire [   `LMF_CTXS-1:0] blocked,
    output wire [   `LMF_CTXS-1:0] pending,
    output wire                    flt_valid,
    output wire [  `LMF_CTX_W-1:0] flt_ctx,
    output wire [`LMF_FAULT_W-1:0] flt_code,
    output wire [            31:0] flt_info
);

  localparam CTXS = `LMF_CTXS;
  localparam CTX_W = `LMF_CTX_W;
  localparam FAULT_W = `LMF_FAULT_W;
  localparam INFO_W = 32;

  reg  [        CTXS-1:0] blocked_reg;
  reg  [        CTXS-1:0] pending_reg;
  reg  [CTXS*FAULT_W-1:0] code_reg;
  reg  [ CTXS*INFO_W-1:0] info_reg;
  reg                     flt_valid_reg;
  reg  [       CTX_W-1:0] flt_ctx_reg;
  reg  [     FAULT_W-1:0] flt_code_reg;
  reg  [      INFO_W-1:0] flt_info_reg;
  wire [        CTXS-1:0] grant;

  // CAPTURE
  genvar c;
  generate
    for (c = 0; c < CTXS; c = c + 1) begin : g_ctx
      localparam [CTX_W-1:0] CTX_INDEX = c;
      reg                   hit;
      reg     [FAULT_W-1:0] code;
      reg     [ INFO_W-1:0] info;
      integer               s;

      always @* begin
        hit  = 1'b0;
        code = {FAULT_W{1'b0}};
        info = {INFO_W{1'b0}};
        for (s = SOURCES - 1; s >= 0; s = s - 1) begin
          if (src_valid[s] && (src_ctx[s*CTX_W+:CTX_W] == CTX_INDEX)) begin
            hit  = 1'b1;
            code = src_code[s*FAULT_W+:FAULT_W];
            info = src_info[s*INFO_W+:INFO_W];
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          blocked_reg[c] <= 1'b0;
          pending_reg[c] <= 1'b0;
        end else begin
          if (hit) blocked_reg[c] <= 1'b1;
          else if (unblock[c]) blocked_reg[c] <= 1'b0;
          if (hit && !pending_reg[c]) pending_reg[c] <= 1'b1;
          else if (grant[c]) pending_reg[c] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (hit && !pending_reg[c]) begin
          code_reg[c*FAULT_W+:FAULT_W] <= code;
          info_reg[c*INFO_W+:INFO_W]   <= info;
        end
      end
    end
  endgenerate

  // REPORT
  lmf_rr_arb #(
      .N(CTXS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(pending_reg),
      .advance(1'b1),
      .grant  (grant)
  );

  integer g;
  always @(posedge clk) begin
    if (!rst_n) begin
      flt_valid_reg <= 1'b0;
      flt_ctx_reg   <= {CTX_W{1'b0}};
      flt_code_reg  <= {FAULT_W{1'b0}};
      flt_info_reg  <= {INFO_W{1'b0}};
    end else begin
      flt_valid_reg <= |grant;
      for (g = 0; g < CTXS; g = g + 1) begin
        if (grant[g]) begin
          flt_ctx_reg  <= g[CTX_W-1:0];
          flt_code_reg <= code_reg[g*FAULT_W+:FAULT_W];
          flt_info_reg <= info_reg[g*INFO_W+:INFO_W];
        end
      end
    end
  end

  assign blocked   = blocked_reg;
  assign pending   = pending_reg;
  assign flt_valid = flt_valid_reg;
  assign flt_ctx   = flt_ctx_reg;
  assign flt_code  = flt_code_reg;
  assign flt_info  = flt_info_reg;

endmodule
