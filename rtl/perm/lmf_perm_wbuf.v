// Write side of the permutation unit: page lookup per lane, row buffer with credits, write port.
`include "lmf_defs.vh"
`include "lmf_perm_defs.vh"

module lmf_perm_wbuf #(
    parameter LANES = 256
) (
    input wire clk,
    input wire rst_n,

    // operation
    input wire op_stop,
    input wire op_coef,

    // result rows
    input wire                                                in_valid,
    input wire [                       LANES*`LMF_LANE_W-1:0] in_lanes,
    input wire [           LANES*`LMF_PERM_PIDX_W(LANES)-1:0] in_pidx,
    input wire [                                   LANES-1:0] in_drop,
    input wire [                 `LMF_PERM_META_W(LANES)-1:0] in_meta,
    input wire [2*`LMF_PERM_PAGES_MAX(LANES)*`LMF_PAGE_W-1:0] dst_table,

    // credits and table users
    output wire credit_ok,
    input  wire credit_take,
    output wire users_dec,
    output wire users_dec_parity,

    // scratchpad write port
    output wire                         spm_req_valid,
    input  wire                         spm_req_ready,
    output wire [      `LMF_BANK_W-1:0] spm_req_bank,
    output wire [      `LMF_PAGE_W-1:0] spm_req_page,
    output wire [            LANES-1:0] spm_req_wen,
    output wire [LANES*`LMF_LANE_W-1:0] spm_req_wdata,
    output wire [LANES*`LMF_PAGE_W-1:0] lane_page,
    input  wire                         spm_wr_err,

    // status
    output wire err_uncorr,
    output wire err_residue,
    output wire busy
);

  localparam LANE_LOG = $clog2(LANES);
  localparam PIDX_W = `LMF_PERM_PIDX_W(LANES);
  localparam LANE_W = `LMF_LANE_W;
  localparam PAGE_W = `LMF_PAGE_W;
  localparam BANK_W = `LMF_BANK_W;
  localparam ROW_BITS = LANES * LANE_W;
  localparam PAGE_BITS = LANES * PAGE_W;
  localparam WR_LAT = `LMF_SPM_WR_LATENCY;
  localparam POISON = LANE_W - 1;

  // A credit comes back 12 cycles after it is taken when the ports grant at once, so 12 rows keep
  // one row per cycle going.
  localparam DEPTH = 12;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam INDEX_W = $clog2(DEPTH);
  localparam [INDEX_W-1:0] LAST = DEPTH - 1;
  localparam ENTRY_W = BANK_W + LANES + PAGE_BITS + ROW_BITS;
  localparam [COUNT_W-1:0] FULL = DEPTH;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  /* verilator lint_off UNUSEDPARAM */
  // Each stage reads only its own fields of the row control.
  `include "lmf_perm_meta.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg  [  INDEX_W-1:0] head_reg;
  reg  [  INDEX_W-1:0] tail_reg;
  reg  [  COUNT_W-1:0] used_reg;
  reg  [  COUNT_W-1:0] free_reg;
  reg                  presented_reg;
  reg  [   WR_LAT-1:0] check_reg;
  reg                  uncorr_reg;
  reg                  residue_reg;

  wire                 push;
  wire [    LANES-1:0] poison;
  wire [PAGE_BITS-1:0] pages;
  wire                 head_valid;
  wire [  ENTRY_W-1:0] head;
  wire                 head_ready;
  wire                 accept;
  wire                 discard;
  wire                 pop;
  wire [  ENTRY_W-1:0] entries       [0:DEPTH-1];

  // PAGE LOOKUP
  // AUTO_COEF rows carry a page index per lane. Other rows name one page for every lane.
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [PIDX_W-1:0] index = op_coef ? in_pidx[lane*PIDX_W+:PIDX_W] : in_meta[M_PIDX+:PIDX_W];
      assign pages[lane*PAGE_W+:PAGE_W] = dst_table[{in_meta[M_PARITY], index}*PAGE_W+:PAGE_W];
      assign poison[lane] = in_lanes[lane*LANE_W+POISON];
    end
  endgenerate

  assign push = in_valid && in_meta[M_EMIT];

  // ROW BUFFER
  // A ring of row registers. The credits guarantee room for every row that arrives.
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg <= {INDEX_W{1'b0}};
      tail_reg <= {INDEX_W{1'b0}};
      used_reg <= {COUNT_W{1'b0}};
    end else begin
      if (push) tail_reg <= (tail_reg == LAST) ? {INDEX_W{1'b0}} : tail_reg + 1'b1;
      if (pop) head_reg <= (head_reg == LAST) ? {INDEX_W{1'b0}} : head_reg + 1'b1;
      used_reg <= used_reg + (push ? COUNT_ONE : {COUNT_W{1'b0}})
          - (pop ? COUNT_ONE : {COUNT_W{1'b0}});
    end
  end

  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      localparam [INDEX_W-1:0] ENTRY = entry;
      reg [ENTRY_W-1:0] row_reg;
      always @(posedge clk) begin
        if (push && tail_reg == ENTRY) begin
          row_reg <= {in_meta[M_BANK+:BANK_W], ~in_drop, pages, in_lanes};
        end
      end
      assign entries[entry] = row_reg;
    end
  endgenerate

  assign head_valid = (used_reg != {COUNT_W{1'b0}});
  assign head = entries[head_reg];

  // WRITE PORT
  // After a stop the remaining rows are dropped, except one already offered to the port, which
  // must stay until it is taken.
  assign accept = spm_req_valid && spm_req_ready;
  assign discard = head_valid && op_stop && !presented_reg;
  assign head_ready = accept || discard;
  assign pop = head_valid && head_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      presented_reg <= 1'b0;
      free_reg <= FULL;
    end else begin
      presented_reg <= spm_req_valid && !spm_req_ready;
      free_reg <= free_reg - (credit_take ? COUNT_ONE : {COUNT_W{1'b0}})
          + (pop ? COUNT_ONE : {COUNT_W{1'b0}});
    end
  end

  // CHECKS
  always @(posedge clk) begin
    if (!rst_n) begin
      check_reg   <= {WR_LAT{1'b0}};
      uncorr_reg  <= 1'b0;
      residue_reg <= 1'b0;
    end else begin
      check_reg   <= {check_reg[WR_LAT-2:0], accept};
      uncorr_reg  <= push && (|poison);
      residue_reg <= spm_wr_err;
    end
  end

  // OUTPUTS
  assign credit_ok = (free_reg != {COUNT_W{1'b0}});
  assign users_dec = in_valid;
  assign users_dec_parity = in_meta[M_PARITY];

  assign spm_req_valid = head_valid && (!op_stop || presented_reg);
  assign spm_req_bank = head[ENTRY_W-1-:BANK_W];
  assign spm_req_page = head[ROW_BITS+:PAGE_W];
  assign spm_req_wen = head[ROW_BITS+PAGE_BITS+:LANES];
  assign spm_req_wdata = head[ROW_BITS-1:0];
  assign lane_page = head[ROW_BITS+:PAGE_BITS];

  assign err_uncorr = uncorr_reg;
  assign err_residue = residue_reg;
  assign busy = head_valid || (|check_reg);

endmodule
