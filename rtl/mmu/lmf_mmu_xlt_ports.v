// Request buffers, round-robin choice and response fan-out of the six translation ports.
`include "lmf_defs.vh"

module lmf_mmu_xlt_ports #(
    parameter PAGE_IDX_W = 11
) (
    input wire clk,
    input wire rst_n,

    // unit ports
    input  wire [                             `LMF_XLT_PORTS-1:0] xlt_req_valid,
    output wire [                             `LMF_XLT_PORTS-1:0] xlt_req_ready,
    input  wire [                  `LMF_XLT_PORTS*`LMF_TAG_W-1:0] xlt_req_tag,
    input  wire [                 `LMF_XLT_PORTS*`LMF_OPND_W-1:0] xlt_req_opnd,
    input  wire [                  `LMF_XLT_PORTS*`LMF_CNT_W-1:0] xlt_req_limb,
    input  wire [            `LMF_XLT_PORTS*`LMF_BLOCK_IDX_W-1:0] xlt_req_block,
    output wire [                             `LMF_XLT_PORTS-1:0] xlt_rsp_valid,
    output wire [`LMF_XLT_PORTS*`LMF_BLOCK_PAGES*`LMF_PAGE_W-1:0] xlt_rsp_pages,
    output wire [                             `LMF_XLT_PORTS-1:0] xlt_rsp_err,

    // request into stage A
    output wire                                                          any_valid,
    input  wire                                                          take,
    output reg  [                                                   2:0] take_port,
    output reg  [`LMF_TAG_W+`LMF_OPND_W+`LMF_CNT_W+`LMF_BLOCK_IDX_W-1:0] take_data,

    // response from stage E
    input wire                                   rsp_valid,
    input wire [                            2:0] rsp_port,
    input wire                                   rsp_err,
    input wire [`LMF_BLOCK_PAGES*PAGE_IDX_W-1:0] rsp_pages
);

  localparam PORTS = `LMF_XLT_PORTS;
  localparam PORT_W = 3;
  localparam TAG_W = `LMF_TAG_W;
  localparam OPND_W = `LMF_OPND_W;
  localparam CNT_W = `LMF_CNT_W;
  localparam BLOCK_W = `LMF_BLOCK_IDX_W;
  localparam PAGE_W = `LMF_PAGE_W;
  localparam BP = `LMF_BLOCK_PAGES;
  localparam REQ_W = TAG_W + OPND_W + CNT_W + BLOCK_W;

  integer i;
  genvar p;

  // PORT BUFFERS
  wire [PORTS-1:0] skid_valid;
  wire [PORTS-1:0] skid_ready;
  wire [REQ_W-1:0] skid_data  [0:PORTS-1];

  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      lmf_skid #(
          .WIDTH(REQ_W)
      ) u_skid (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid(xlt_req_valid[p]),
          .s_ready(xlt_req_ready[p]),
          .s_data({
            xlt_req_tag[p*TAG_W+:TAG_W],
            xlt_req_opnd[p*OPND_W+:OPND_W],
            xlt_req_limb[p*CNT_W+:CNT_W],
            xlt_req_block[p*BLOCK_W+:BLOCK_W]
          }),
          .m_valid(skid_valid[p]),
          .m_ready(skid_ready[p]),
          .m_data(skid_data[p])
      );
    end
  endgenerate

  // ARBITRATION
  wire [PORTS-1:0] grant;

  lmf_rr_arb #(
      .N(PORTS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(skid_valid),
      .advance(take),
      .grant  (grant)
  );

  assign skid_ready = take ? grant : {PORTS{1'b0}};

  always @* begin
    take_port = {PORT_W{1'b0}};
    take_data = {REQ_W{1'b0}};
    for (i = 0; i < PORTS; i = i + 1) begin
      if (grant[i]) begin
        take_port = i[PORT_W-1:0];
        take_data = skid_data[i];
      end
    end
  end

  assign any_valid = |skid_valid;

  // RESPONSES
  reg [BP*PAGE_W-1:0] rsp_wide;
  always @* begin
    rsp_wide = {BP * PAGE_W{1'b0}};
    for (i = 0; i < BP; i = i + 1) begin
      rsp_wide[i*PAGE_W+:PAGE_IDX_W] = rsp_pages[i*PAGE_IDX_W+:PAGE_IDX_W];
    end
  end

  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_rsp
      assign xlt_rsp_valid[p] = rsp_valid && (rsp_port == p);
      assign xlt_rsp_err[p] = rsp_err;
      assign xlt_rsp_pages[p*BP*PAGE_W+:BP*PAGE_W] = rsp_wide;
    end
  endgenerate

endmodule
