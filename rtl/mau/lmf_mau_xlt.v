// Translation port shared by the streams of a unit, with answers routed back in request order.
`include "lmf_defs.vh"

module lmf_mau_xlt #(
    parameter STREAMS = 4
) (
    input wire clk,
    input wire rst_n,

    // stream requests
    input  wire [                 STREAMS-1:0] want,
    input  wire [                 STREAMS-1:0] urgent,
    input  wire [      STREAMS*`LMF_TAG_W-1:0] want_tag,
    input  wire [     STREAMS*`LMF_OPND_W-1:0] want_opnd,
    input  wire [      STREAMS*`LMF_CNT_W-1:0] want_limb,
    input  wire [STREAMS*`LMF_BLOCK_IDX_W-1:0] want_block,
    output wire [                 STREAMS-1:0] grant,
    output wire [                 STREAMS-1:0] answer,

    // memory manager port
    output wire                        xlt_req_valid,
    input  wire                        xlt_req_ready,
    output wire [      `LMF_TAG_W-1:0] xlt_req_tag,
    output wire [     `LMF_OPND_W-1:0] xlt_req_opnd,
    output wire [      `LMF_CNT_W-1:0] xlt_req_limb,
    output wire [`LMF_BLOCK_IDX_W-1:0] xlt_req_block,
    input  wire                        xlt_rsp_valid
);

  localparam ID_W = (STREAMS > 1) ? $clog2(STREAMS) : 1;
  localparam OPEN = 2 * STREAMS;  // two table entries per stream

  reg                            req_valid_reg;
  reg     [      `LMF_TAG_W-1:0] req_tag_reg;
  reg     [     `LMF_OPND_W-1:0] req_opnd_reg;
  reg     [      `LMF_CNT_W-1:0] req_limb_reg;
  reg     [`LMF_BLOCK_IDX_W-1:0] req_block_reg;
  reg     [            ID_W-1:0] req_id_reg;

  reg     [         STREAMS-1:0] pick;
  reg     [            ID_W-1:0] pick_id;
  wire                           load;
  wire                           fire;
  wire                           order_valid;
  wire    [            ID_W-1:0] order_id;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                           order_ready;  // at most two open requests per stream
  wire    [  $clog2(OPEN+1)-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */
  integer                        stream;

  // PICK
  // A stream that has not asked for the block it stands on goes first, so that a starting stream
  // is never held up by another stream's prefetch. Ties go to the lower index.
  always @* begin
    pick    = {STREAMS{1'b0}};
    pick_id = {ID_W{1'b0}};
    for (stream = STREAMS - 1; stream >= 0; stream = stream - 1) begin
      if (want[stream] && urgent[stream]) begin
        pick    = {STREAMS{1'b0}};
        pick[stream] = 1'b1;
        pick_id = stream[ID_W-1:0];
      end
    end
    if (!(|(want & urgent))) begin
      for (stream = STREAMS - 1; stream >= 0; stream = stream - 1) begin
        if (want[stream]) begin
          pick    = {STREAMS{1'b0}};
          pick[stream] = 1'b1;
          pick_id = stream[ID_W-1:0];
        end
      end
    end
  end

  assign load  = !req_valid_reg || xlt_req_ready;
  assign grant = load ? pick : {STREAMS{1'b0}};
  assign fire  = req_valid_reg && xlt_req_ready;

  // REQUEST REGISTER
  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
    end else if (load) begin
      req_valid_reg <= |want;
    end
  end

  always @(posedge clk) begin
    if (load && (|want)) begin
      req_tag_reg   <= want_tag[pick_id*`LMF_TAG_W+:`LMF_TAG_W];
      req_opnd_reg  <= want_opnd[pick_id*`LMF_OPND_W+:`LMF_OPND_W];
      req_limb_reg  <= want_limb[pick_id*`LMF_CNT_W+:`LMF_CNT_W];
      req_block_reg <= want_block[pick_id*`LMF_BLOCK_IDX_W+:`LMF_BLOCK_IDX_W];
      req_id_reg    <= pick_id;
    end
  end

  assign xlt_req_valid = req_valid_reg;
  assign xlt_req_tag   = req_tag_reg;
  assign xlt_req_opnd  = req_opnd_reg;
  assign xlt_req_limb  = req_limb_reg;
  assign xlt_req_block = req_block_reg;

  // RESPONSE ORDER
  lmf_fifo #(
      .WIDTH(ID_W),
      .DEPTH(OPEN)
  ) u_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fire),
      .s_ready(order_ready),
      .s_data (req_id_reg),
      .m_valid(order_valid),
      .m_ready(xlt_rsp_valid),
      .m_data (order_id),
      .count  (order_count)
  );

  genvar index;
  generate
    for (index = 0; index < STREAMS; index = index + 1) begin : g_answer
      assign answer[index] = xlt_rsp_valid && order_valid && (order_id == index);
    end
  endgenerate

endmodule
