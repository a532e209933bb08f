// Owner lookup for uncorrectable words found by the patrol scrubber.
`include "lmf_defs.vh"

module lmf_rel_scrub (
    input wire clk,
    input wire rst_n,

    input wire                   scrub_err_valid,
    input wire [`LMF_PAGE_W-1:0] scrub_err_page,
    input wire [           31:0] now,

    output wire                   own_req_valid,
    output wire [`LMF_PAGE_W-1:0] own_req_page,
    input  wire                   own_rsp_valid,
    input  wire [ `LMF_CTX_W-1:0] own_rsp_ctx,
    input  wire                   own_rsp_committed,
    input  wire                   own_rsp_owned,

    output wire                   found,      // every report, for the counter
    output wire                   flt_valid,  // the page belongs to a committed version
    output wire [ `LMF_CTX_W-1:0] flt_ctx,
    output wire [`LMF_PAGE_W-1:0] flt_page,
    output wire [           31:0] flt_time
);

  localparam CTX_W = `LMF_CTX_W;
  localparam PAGE_W = `LMF_PAGE_W;
  localparam TIME_W = 32;
  localparam OPEN_W = PAGE_W + TIME_W;
  // The memory manager answers in order after a fixed two cycles, so at most three lookups are open.
  localparam OPEN_DEPTH = 4;

  reg               err_valid_reg;
  reg  [PAGE_W-1:0] err_page_reg;
  reg  [TIME_W-1:0] err_time_reg;
  reg               flt_valid_reg;
  reg  [ CTX_W-1:0] flt_ctx_reg;
  reg  [PAGE_W-1:0] flt_page_reg;
  reg  [TIME_W-1:0] flt_time_reg;
  wire              open_ready;
  wire              open_valid;
  wire [OPEN_W-1:0] open_head;
  wire              charge;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       2:0] unused_open_count;  // occupancy is not needed, open_ready tells full
  /* verilator lint_on UNUSEDSIGNAL */

  // REQUEST
  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
      err_page_reg  <= {PAGE_W{1'b0}};
      err_time_reg  <= {TIME_W{1'b0}};
    end else begin
      err_valid_reg <= scrub_err_valid;
      err_page_reg  <= scrub_err_page;
      err_time_reg  <= now;
    end
  end

  lmf_fifo #(
      .WIDTH(OPEN_W),
      .DEPTH(OPEN_DEPTH)
  ) u_open (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(err_valid_reg),
      .s_ready(open_ready),
      .s_data ({err_time_reg, err_page_reg}),
      .m_valid(open_valid),
      .m_ready(own_rsp_valid),
      .m_data (open_head),
      .count  (unused_open_count)
  );

  // RESPONSE
  assign charge = own_rsp_valid && open_valid && own_rsp_owned && own_rsp_committed;

  always @(posedge clk) begin
    if (!rst_n) begin
      flt_valid_reg <= 1'b0;
      flt_ctx_reg   <= {CTX_W{1'b0}};
      flt_page_reg  <= {PAGE_W{1'b0}};
      flt_time_reg  <= {TIME_W{1'b0}};
    end else begin
      flt_valid_reg <= charge;
      flt_ctx_reg   <= own_rsp_ctx;
      flt_page_reg  <= open_head[PAGE_W-1:0];
      flt_time_reg  <= open_head[PAGE_W+:TIME_W];
    end
  end

  assign own_req_valid = rst_n && err_valid_reg && open_ready;
  assign own_req_page  = err_page_reg;
  assign found         = err_valid_reg;
  assign flt_valid     = flt_valid_reg;
  assign flt_ctx       = flt_ctx_reg;
  assign flt_page      = flt_page_reg;
  assign flt_time      = flt_time_reg;

endmodule
