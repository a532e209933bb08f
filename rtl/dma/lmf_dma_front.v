// Operation table, chunk planner and translation walk of the data DMA.
`include "lmf_defs.vh"

module lmf_dma_front #(
    parameter LANES = 256,
    parameter BUFFERS = 36,
    parameter BUFFER_W = 6,
    parameter CHUNK_PAGES = 1
) (
    input wire clk,
    input wire rst_n,

    // issue and completion
    input  wire                     iss_valid,
    output wire                     iss_ready,
    input  wire [   `LMF_UOP_W-1:0] iss_uop,
    input  wire [   `LMF_TAG_W-1:0] iss_tag,
    output wire                     cpl_valid,
    output wire [   `LMF_TAG_W-1:0] cpl_tag,
    output wire [`LMF_STATUS_W-1:0] cpl_status,

    // translation
    output wire                                    xlt_req_valid,
    input  wire                                    xlt_req_ready,
    output wire [                  `LMF_TAG_W-1:0] xlt_req_tag,
    output wire [                 `LMF_OPND_W-1:0] xlt_req_opnd,
    output wire [                  `LMF_CNT_W-1:0] xlt_req_limb,
    output wire [            `LMF_BLOCK_IDX_W-1:0] xlt_req_block,
    input  wire                                    xlt_rsp_valid,
    input  wire [`LMF_BLOCK_PAGES*`LMF_PAGE_W-1:0] xlt_rsp_pages,
    input  wire                                    xlt_rsp_err,

    // chunks
    output wire                               chunk_valid,
    input  wire                               chunk_ready,
    output wire [                        1:0] chunk_op,
    output wire                               chunk_store,
    output wire [               BUFFER_W-1:0] chunk_buffer,
    output wire [CHUNK_PAGES*`LMF_PAGE_W-1:0] chunk_pages,
    output wire [            `LMF_BANK_W-1:0] chunk_bank,
    output wire [            `LMF_ADDR_W-1:0] chunk_addr,
    output wire                               chunk_split,
    output wire [                        4:0] chunk_first_beats,
    input  wire [                BUFFERS-1:0] buffer_free,

    // chunk ends and errors
    input wire [3:0] done_valid,
    input wire [7:0] done_op,
    input wire [3:0] set_buserr,
    input wire [3:0] set_uncorr,
    input wire [3:0] set_residue,
    output wire [3:0] op_stop,
    output wire [3:0] op_killed,
    output wire [4*`LMF_CTX_W-1:0] op_ctx,

    // bursts on the bus
    input wire       bus_start,
    input wire [1:0] bus_start_op,
    input wire [1:0] bus_end_valid,
    input wire [3:0] bus_end_op,

    // context kill
    input  wire                  kill_valid,
    input  wire [`LMF_CTX_W-1:0] kill_ctx,
    input  wire                  kill_other_busy,
    output wire                  kill_ack,
    output wire [ `LMF_CTXS-1:0] ctx_bursts,

    output wire busy
);

  localparam PAYLOAD_W = 1 + `LMF_CNT_W + `LMF_LOGN_W + `LMF_ADDR_W + `LMF_WORD_W + `LMF_TAG_W;

  wire iss_store;
  wire [PAYLOAD_W-1:0] iss_payload;
  wire plan_valid;
  wire plan_ready;
  wire [1:0] plan_op;
  wire [PAYLOAD_W-1:0] plan_payload;
  wire plan_store;
  wire [`LMF_CNT_W-1:0] plan_cnt;
  wire [`LMF_LOGN_W-1:0] plan_logn;
  wire [`LMF_ADDR_W-1:0] plan_addr;
  wire [`LMF_WORD_W-1:0] plan_stride;
  wire [`LMF_TAG_W-1:0] plan_tag;
  wire [3:0] plan_set_uncorr;
  wire plan_idle;
  wire issued_valid;
  wire [1:0] issued_op;
  wire walk_start;
  wire [`LMF_TAG_W-1:0] walk_tag;
  wire [`LMF_OPND_W-1:0] walk_opnd;
  wire [`LMF_CNT_W-1:0] walk_cnt;
  wire [2:0] walk_blocks_log;
  wire walk_flush;
  wire walk_quiet;
  wire head_valid;
  wire [`LMF_BLOCK_PAGES*`LMF_PAGE_W-1:0] head_pages;
  wire head_err;
  wire head_pop;

  // ---------------------------------------------------------------------------------------------
  // OPERATIONS
  // ---------------------------------------------------------------------------------------------

  assign iss_store = (`LMF_UOP_OP(iss_uop) == `LMF_OP_STORE);
  assign iss_payload = {
    iss_store,
    `LMF_UOP_CNT(iss_uop),
    `LMF_UOP_LOGN(iss_uop),
    `LMF_UOP_ADDR(iss_uop),
    `LMF_UOP_STRIDE(iss_uop),
    iss_tag
  };
  assign {plan_store, plan_cnt, plan_logn, plan_addr, plan_stride, plan_tag} = plan_payload;

  lmf_dma_ops #(
      .PAYLOAD_W   (PAYLOAD_W),
      .DONE_SOURCES(4),
      .BUS_SOURCES (2),
      .COUNT_W     (7)
  ) u_ops (
      .clk            (clk),
      .rst_n          (rst_n),
      .iss_valid      (iss_valid),
      .iss_ready      (iss_ready),
      .iss_ctx        (`LMF_UOP_CTX(iss_uop)),
      .iss_tag        (iss_tag),
      .iss_payload    (iss_payload),
      .plan_valid     (plan_valid),
      .plan_ready     (plan_ready),
      .plan_op        (plan_op),
      .plan_payload   (plan_payload),
      .issued_valid   (issued_valid),
      .issued_op      (issued_op),
      .chunk_start    (chunk_valid && chunk_ready),
      .chunk_start_op (chunk_op),
      .done_valid     (done_valid),
      .done_op        (done_op),
      .bus_start      (bus_start),
      .bus_start_op   (bus_start_op),
      .bus_end_valid  (bus_end_valid),
      .bus_end_op     (bus_end_op),
      .set_buserr     (set_buserr),
      .set_uncorr     (plan_set_uncorr | set_uncorr),
      .set_residue    (set_residue),
      .op_stop        (op_stop),
      .op_killed      (op_killed),
      .op_ctx         (op_ctx),
      .cpl_valid      (cpl_valid),
      .cpl_tag        (cpl_tag),
      .cpl_status     (cpl_status),
      .kill_valid     (kill_valid),
      .kill_ctx       (kill_ctx),
      .kill_other_busy(kill_other_busy),
      .kill_ack       (kill_ack),
      .ctx_bursts     (ctx_bursts),
      .busy           (busy)
  );

  // ---------------------------------------------------------------------------------------------
  // PLANNER AND TRANSLATION
  // ---------------------------------------------------------------------------------------------

  lmf_dma_plan #(
      .LANES      (LANES),
      .BUFFERS    (BUFFERS),
      .BUFFER_W   (BUFFER_W),
      .CHUNK_PAGES(CHUNK_PAGES)
  ) u_plan (
      .clk              (clk),
      .rst_n            (rst_n),
      .plan_valid       (plan_valid),
      .plan_ready       (plan_ready),
      .plan_op          (plan_op),
      .plan_store       (plan_store),
      .plan_cnt         (plan_cnt),
      .plan_logn        (plan_logn),
      .plan_addr        (plan_addr),
      .plan_stride      (plan_stride),
      .plan_tag         (plan_tag),
      .op_stop          (op_stop),
      .issued_valid     (issued_valid),
      .issued_op        (issued_op),
      .set_uncorr       (plan_set_uncorr),
      .walk_start       (walk_start),
      .walk_tag         (walk_tag),
      .walk_opnd        (walk_opnd),
      .walk_cnt         (walk_cnt),
      .walk_blocks_log  (walk_blocks_log),
      .walk_flush       (walk_flush),
      .walk_quiet       (walk_quiet),
      .head_valid       (head_valid),
      .head_pages       (head_pages),
      .head_err         (head_err),
      .head_pop         (head_pop),
      .chunk_valid      (chunk_valid),
      .chunk_ready      (chunk_ready),
      .chunk_op         (chunk_op),
      .chunk_store      (chunk_store),
      .chunk_buffer     (chunk_buffer),
      .chunk_pages      (chunk_pages),
      .chunk_bank       (chunk_bank),
      .chunk_addr       (chunk_addr),
      .chunk_split      (chunk_split),
      .chunk_first_beats(chunk_first_beats),
      .buffer_free      (buffer_free),
      .idle             (plan_idle)
  );

  lmf_dma_xlt u_xlt (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_valid     (walk_start),
      .start_tag       (walk_tag),
      .start_opnd      (walk_opnd),
      .start_cnt       (walk_cnt),
      .start_blocks_log(walk_blocks_log),
      .flush           (walk_flush),
      .quiet           (walk_quiet),
      .xlt_req_valid   (xlt_req_valid),
      .xlt_req_ready   (xlt_req_ready),
      .xlt_req_tag     (xlt_req_tag),
      .xlt_req_opnd    (xlt_req_opnd),
      .xlt_req_limb    (xlt_req_limb),
      .xlt_req_block   (xlt_req_block),
      .xlt_rsp_valid   (xlt_rsp_valid),
      .xlt_rsp_pages   (xlt_rsp_pages),
      .xlt_rsp_err     (xlt_rsp_err),
      .head_valid      (head_valid),
      .head_pages      (head_pages),
      .head_err        (head_err),
      .head_pop        (head_pop)
  );

  // UNUSED
  // The planner idle flag only feeds the checkers.

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_front = ^{plan_idle, iss_uop};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
