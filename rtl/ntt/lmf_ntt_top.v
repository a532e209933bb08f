// NTT unit: forward and inverse negacyclic transforms in constant-geometry passes.
`include "lmf_defs.vh"
`include "lmf_ntt_defs.vh"

module lmf_ntt_top #(
    parameter LANES = 256
) (
    input wire clk,
    input wire rst_n,

    // issue and completion
    input  wire                     iss_valid,
    output wire                     iss_ready,
    input  wire [   `LMF_UOP_W-1:0] iss_uop,
    input  wire [   `LMF_TAG_W-1:0] iss_tag,
    /* verilator lint_off UNUSEDSIGNAL */
    // A reissue runs exactly like the first issue, see the note below.
    input  wire                     iss_retry,
    /* verilator lint_on UNUSEDSIGNAL */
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

    // scratchpad read port (SPM_P_NTT_RD)
    output wire                         spm_rd_req_valid,
    input  wire                         spm_rd_req_ready,
    output wire                         spm_rd_req_write,
    output wire [      `LMF_BANK_W-1:0] spm_rd_req_bank,
    output wire [      `LMF_PAGE_W-1:0] spm_rd_req_page,
    input  wire                         spm_rd_rsp_valid,
    input  wire [LANES*`LMF_LANE_W-1:0] spm_rd_rsp_rdata,

    // scratchpad write port (SPM_P_NTT_WR)
    output wire                         spm_wr_req_valid,
    input  wire                         spm_wr_req_ready,
    output wire                         spm_wr_req_write,
    output wire [      `LMF_BANK_W-1:0] spm_wr_req_bank,
    output wire [      `LMF_PAGE_W-1:0] spm_wr_req_page,
    output wire [            LANES-1:0] spm_wr_req_wen,
    output wire [LANES*`LMF_LANE_W-1:0] spm_wr_req_wdata,
    input  wire                         spm_wr_err,

    // twiddle service
    output wire                       tw_req_valid,
    input  wire                       tw_req_ready,
    output wire [     `LMF_CTX_W-1:0] tw_req_ctx,
    output wire [    `LMF_ADDR_W-1:0] tw_req_addr,
    output wire [                7:0] tw_req_beats,
    output wire [    `LMF_WORD_W-1:0] tw_req_q,
    output wire [    `LMF_LOGN_W-1:0] tw_req_logn,
    input  wire                       tw_rsp_valid,
    input  wire                       tw_rsp_slot,
    input  wire [                1:0] tw_slot_ready,
    input  wire [                1:0] tw_slot_err,
    output wire                       tw_rd_valid,
    output wire                       tw_rd_slot,
    output wire [                7:0] tw_rd_beat,
    input  wire [`LMF_AXI_DATA_W-1:0] tw_rd_data,
    input  wire [  16*`LMF_RES_W-1:0] tw_rd_res,
    input  wire                       tw_rd_uncorr,
    output wire                       tw_release_valid,
    output wire                       tw_release_slot,
    output wire [     `LMF_CTX_W-1:0] tw_release_ctx,

    // context kill
    input  wire                  kill_valid,
    input  wire [`LMF_CTX_W-1:0] kill_ctx,
    output wire                  kill_ack
);

  localparam WORD_W = `LMF_WORD_W;
  localparam LANE_W = `LMF_LANE_W;
  localparam TW_W = `LMF_NTT_TW_W;
  localparam CC_W = `LMF_NTT_CC_W;
  localparam PASS_W = `LMF_NTT_PASS_W;
  localparam CNT_W = `LMF_CNT_W;
  localparam WB_IDX_W = `LMF_NTT_WB_IDX_W;
  localparam MUL_LAT = `LMF_NTT_MUL_LAT;
  localparam ROW_BITS = LANES * LANE_W;

  // CONTROL
  wire                     rd_start;
  wire                     rd_slot;
  wire                     rd_inverse;
  wire [  `LMF_LOGN_W-1:0] rd_logn;
  wire [        CNT_W-1:0] rd_cnt;
  wire [   `LMF_TAG_W-1:0] rd_tag;
  wire                     rd_tw_slot;
  wire                     rd_stop;
  wire                     rd_done;
  wire [     2*WORD_W-1:0] op_q;
  wire [     2*WORD_W-1:0] op_qinv;
  wire [     2*WORD_W-1:0] op_cnst;
  wire [ 2*`LMF_RES_W-1:0] op_cnst_res;
  wire [              1:0] op_drop;
  wire [              1:0] wb_busy;
  wire [              1:0] err_residue;
  wire [              1:0] err_uncorr;
  wire [              1:0] err_xlt;
  wire [              1:0] err_twiddle;
  wire [              1:0] twl_err;
  wire                     twl_halted;
  wire                     seq_stop;
  wire [              1:0] twmul_err;
  wire [              1:0] core_err;
  wire [              1:0] wbuf_err;

  // READ ISSUER AND LOADER
  wire [       PASS_W-1:0] seq_pass;
  wire [              1:0] lane_busy;
  wire [              1:0] lane_valid;
  wire [     2*PASS_W-1:0] lane_pass;
  wire                     rf_valid;
  wire [       3*TW_W-1:0] rf_data;
  wire                     rf_pop;
  wire                     gather_write;
  wire [              3:0] gather_row;
  wire                     gather_free_valid;
  wire [              3:0] gather_free_base;
  wire                     gather_free_radix4;
  wire                     lw_valid;
  wire                     lw_buffer;
  wire                     lw_vector;
  wire [              3:0] lw_block;
  wire [      16*TW_W-1:0] lw_data;

  // WRITE BUFFER
  wire [       WB_IDX_W:0] wb_free;
  wire [     WB_IDX_W-1:0] wb_tail;
  wire                     wb_alloc_valid;
  wire                     wb_alloc_radix4;
  wire                     wb_alloc_pad;
  wire [4*`LMF_PAGE_W-1:0] wb_alloc_page;
  wire [4*`LMF_BANK_W-1:0] wb_alloc_bank;
  wire                     wb_alloc_op;
  wire [        CNT_W-1:0] wb_alloc_limb;
  wire [       PASS_W-1:0] wb_alloc_pass;
  wire                     wb_done_valid;
  wire                     wb_done_op;
  wire [        CNT_W-1:0] wb_done_limb;
  wire [       PASS_W-1:0] wb_done_pass;

  // CHUNK PIPELINE
  wire                     ec_valid;
  wire [         CC_W-1:0] ec_data;
  wire                     mc_valid;
  wire [         CC_W-1:0] mc_data;
  wire                     pc_valid;
  wire [         CC_W-1:0] pc_data;
  wire                     lc_valid;
  wire [         CC_W-1:0] lc_data;
  wire                     oc_valid;
  wire [         CC_W-1:0] oc_data;
  wire                     ext_valid;
  wire [         CC_W-1:0] ext_data;
  wire [     ROW_BITS-1:0] chunk_words;
  wire [     ROW_BITS-1:0] core_words;
  wire [     ROW_BITS-1:0] oc_words;
  wire [   ROW_BITS/2-1:0] scaled;
  wire [ LANES/4*TW_W-1:0] tw_first;
  wire [ LANES/4*TW_W-1:0] tw_second;
  wire [ LANES/4*TW_W-1:0] tw_late;
  wire                     mc_op;

  // OPERATIONS
  lmf_ntt_ctrl #(
      .LANES(LANES)
  ) u_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .iss_valid       (iss_valid),
      .iss_ready       (iss_ready),
      .iss_uop         (iss_uop),
      .iss_tag         (iss_tag),
      .cpl_valid       (cpl_valid),
      .cpl_tag         (cpl_tag),
      .cpl_status      (cpl_status),
      .tw_req_valid    (tw_req_valid),
      .tw_req_ready    (tw_req_ready),
      .tw_req_ctx      (tw_req_ctx),
      .tw_req_addr     (tw_req_addr),
      .tw_req_beats    (tw_req_beats),
      .tw_req_q        (tw_req_q),
      .tw_req_logn     (tw_req_logn),
      .tw_rsp_valid    (tw_rsp_valid),
      .tw_rsp_slot     (tw_rsp_slot),
      .tw_slot_ready   (tw_slot_ready),
      .tw_slot_err     (tw_slot_err),
      .tw_release_valid(tw_release_valid),
      .tw_release_slot (tw_release_slot),
      .tw_release_ctx  (tw_release_ctx),
      .kill_valid      (kill_valid),
      .kill_ctx        (kill_ctx),
      .kill_ack        (kill_ack),
      .rd_start        (rd_start),
      .rd_slot         (rd_slot),
      .rd_inverse      (rd_inverse),
      .rd_logn         (rd_logn),
      .rd_cnt          (rd_cnt),
      .rd_tag          (rd_tag),
      .rd_tw_slot      (rd_tw_slot),
      .rd_stop         (rd_stop),
      .rd_done         (rd_done),
      .op_q            (op_q),
      .op_qinv         (op_qinv),
      .op_cnst         (op_cnst),
      .op_cnst_res     (op_cnst_res),
      .op_drop         (op_drop),
      .err_residue     (err_residue),
      .err_uncorr      (err_uncorr),
      .err_xlt         (err_xlt),
      .err_twiddle     (err_twiddle),
      .wb_busy         (wb_busy)
  );

  // A reissue needs nothing special: sources are never written, and the memory manager returns
  // the same destination and scratch pages.
  assign err_residue = twl_err | twmul_err | core_err | wbuf_err;
  assign seq_stop = rd_stop || twl_halted;

  // READ ISSUER
  lmf_ntt_seq #(
      .LANES(LANES)
  ) u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .rd_start          (rd_start),
      .rd_slot           (rd_slot),
      .rd_inverse        (rd_inverse),
      .rd_logn           (rd_logn),
      .rd_cnt            (rd_cnt),
      .rd_tag            (rd_tag),
      .rd_stop           (seq_stop),
      .rd_done           (rd_done),
      .err_uncorr        (err_uncorr),
      .err_xlt           (err_xlt),
      .xlt_req_valid     (xlt_req_valid),
      .xlt_req_ready     (xlt_req_ready),
      .xlt_req_tag       (xlt_req_tag),
      .xlt_req_opnd      (xlt_req_opnd),
      .xlt_req_limb      (xlt_req_limb),
      .xlt_req_block     (xlt_req_block),
      .xlt_rsp_valid     (xlt_rsp_valid),
      .xlt_rsp_pages     (xlt_rsp_pages),
      .xlt_rsp_err       (xlt_rsp_err),
      .spm_req_valid     (spm_rd_req_valid),
      .spm_req_ready     (spm_rd_req_ready),
      .spm_req_bank      (spm_rd_req_bank),
      .spm_req_page      (spm_rd_req_page),
      .spm_rsp_valid     (spm_rd_rsp_valid),
      .spm_rsp_rdata     (spm_rd_rsp_rdata),
      .gather_write      (gather_write),
      .gather_row        (gather_row),
      .gather_free_valid (gather_free_valid),
      .gather_free_base  (gather_free_base),
      .gather_free_radix4(gather_free_radix4),
      .seq_pass          (seq_pass),
      .lane_busy         (lane_busy),
      .lane_valid        (lane_valid),
      .lane_pass         (lane_pass),
      .rf_valid          (rf_valid),
      .rf_data           (rf_data),
      .rf_pop            (rf_pop),
      .wb_free           (wb_free),
      .wb_tail           (wb_tail),
      .wb_alloc_valid    (wb_alloc_valid),
      .wb_alloc_radix4   (wb_alloc_radix4),
      .wb_alloc_pad      (wb_alloc_pad),
      .wb_alloc_page     (wb_alloc_page),
      .wb_alloc_bank     (wb_alloc_bank),
      .wb_alloc_op       (wb_alloc_op),
      .wb_alloc_limb     (wb_alloc_limb),
      .wb_alloc_pass     (wb_alloc_pass),
      .wb_done_valid     (wb_done_valid),
      .wb_done_op        (wb_done_op),
      .wb_done_limb      (wb_done_limb),
      .wb_done_pass      (wb_done_pass),
      .ec_valid          (ec_valid),
      .ec_data           (ec_data)
  );

  assign spm_rd_req_write = 1'b0;

  // TWIDDLE LOADER
  lmf_ntt_twl #(
      .LANES(LANES)
  ) u_twl (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_start    (rd_start),
      .rd_slot     (rd_slot),
      .rd_inverse  (rd_inverse),
      .rd_logn     (rd_logn),
      .rd_cnt      (rd_cnt),
      .rd_tw_slot  (rd_tw_slot),
      .rd_done     (rd_done),
      .rd_q        (op_q[rd_slot*WORD_W+:WORD_W]),
      .rd_qinv     (op_qinv[rd_slot*WORD_W+:WORD_W]),
      .err_residue (twl_err),
      .err_twiddle (err_twiddle),
      .halted      (twl_halted),
      .tw_rd_valid (tw_rd_valid),
      .tw_rd_slot  (tw_rd_slot),
      .tw_rd_beat  (tw_rd_beat),
      .tw_rd_data  (tw_rd_data),
      .tw_rd_res   (tw_rd_res),
      .tw_rd_uncorr(tw_rd_uncorr),
      .seq_pass    (seq_pass),
      .lane_busy   (lane_busy),
      .lane_valid  (lane_valid),
      .lane_pass   (lane_pass),
      .rf_valid    (rf_valid),
      .rf_data     (rf_data),
      .rf_pop      (rf_pop),
      .lw_valid    (lw_valid),
      .lw_buffer   (lw_buffer),
      .lw_vector   (lw_vector),
      .lw_block    (lw_block),
      .lw_data     (lw_data)
  );

  // CHUNK TIMING
  // Chunks enter the twiddle multipliers one cycle after the early point and the butterflies
  // one multiplier latency later; the gather cut happens one cycle ahead of whichever consumes it.
  lmf_ntt_delay #(
      .WIDTH(CC_W),
      .DEPTH(1)
  ) u_mul_time (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ec_valid),
      .in_data  (ec_data),
      .out_valid(mc_valid),
      .out_data (mc_data)
  );

  lmf_ntt_delay #(
      .WIDTH(CC_W),
      .DEPTH(MUL_LAT)
  ) u_cut_time (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ec_valid),
      .in_data  (ec_data),
      .out_valid(pc_valid),
      .out_data (pc_data)
  );

  lmf_ntt_delay #(
      .WIDTH(CC_W),
      .DEPTH(1)
  ) u_launch_time (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pc_valid),
      .in_data  (pc_data),
      .out_valid(lc_valid),
      .out_data (lc_data)
  );

  assign ext_valid = (ec_valid && ec_data[`LMF_NTT_GD_SCALE])
      || (pc_valid && !pc_data[`LMF_NTT_GD_SCALE]);
  assign ext_data = (ec_valid && ec_data[`LMF_NTT_GD_SCALE]) ? ec_data : pc_data;

  // GATHER ROWS
  lmf_ntt_gather #(
      .LANES(LANES)
  ) u_gather (
      .clk        (clk),
      .row_write  (gather_write),
      .row_index  (gather_row),
      .row_data   (spm_rd_rsp_rdata),
      .ext_valid  (ext_valid),
      .ext_data   (ext_data),
      .chunk_words(chunk_words),
      .free_valid (gather_free_valid),
      .free_base  (gather_free_base),
      .free_radix4(gather_free_radix4)
  );

  // TWIDDLE MULTIPLIERS
  assign mc_op = mc_data[`LMF_NTT_GD_OP];

  lmf_ntt_twmul #(
      .LANES(LANES)
  ) u_twmul (
      .clk        (clk),
      .rst_n      (rst_n),
      .lw_valid   (lw_valid),
      .lw_buffer  (lw_buffer),
      .lw_vector  (lw_vector),
      .lw_block   (lw_block),
      .lw_data    (lw_data),
      .mc_valid   (mc_valid),
      .mc_data    (mc_data),
      .mc_q       (op_q[mc_op*WORD_W+:WORD_W]),
      .mc_qinv    (op_qinv[mc_op*WORD_W+:WORD_W]),
      .mc_cnst    (op_cnst[mc_op*WORD_W+:WORD_W]),
      .mc_cnst_res(op_cnst_res[mc_op*`LMF_RES_W+:`LMF_RES_W]),
      .mc_words   (chunk_words[ROW_BITS/2-1:0]),
      .lc_valid   (lc_valid),
      .lc_data    (lc_data),
      .tw_first   (tw_first),
      .tw_second  (tw_second),
      .tw_late    (tw_late),
      .scaled     (scaled),
      .err_residue(twmul_err)
  );

  // BUTTERFLIES
  assign core_words = lc_data[`LMF_NTT_GD_SCALE] ? {{(ROW_BITS / 2) {1'b0}}, scaled} : chunk_words;

  lmf_ntt_core #(
      .LANES(LANES)
  ) u_core (
      .clk        (clk),
      .rst_n      (rst_n),
      .lc_valid   (lc_valid),
      .lc_data    (lc_data),
      .lc_words   (core_words),
      .tw_first   (tw_first),
      .tw_second  (tw_second),
      .tw_late    (tw_late),
      .op_q       (op_q),
      .op_qinv    (op_qinv),
      .oc_valid   (oc_valid),
      .oc_data    (oc_data),
      .oc_words   (oc_words),
      .err_residue(core_err)
  );

  // WRITE BUFFER
  lmf_ntt_wbuf #(
      .LANES(LANES)
  ) u_wbuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .wb_free      (wb_free),
      .wb_tail      (wb_tail),
      .alloc_valid  (wb_alloc_valid),
      .alloc_radix4 (wb_alloc_radix4),
      .alloc_pad    (wb_alloc_pad),
      .alloc_page   (wb_alloc_page),
      .alloc_bank   (wb_alloc_bank),
      .alloc_op     (wb_alloc_op),
      .alloc_limb   (wb_alloc_limb),
      .alloc_pass   (wb_alloc_pass),
      .oc_valid     (oc_valid),
      .oc_data      (oc_data),
      .oc_words     (oc_words),
      .spm_req_valid(spm_wr_req_valid),
      .spm_req_ready(spm_wr_req_ready),
      .spm_req_bank (spm_wr_req_bank),
      .spm_req_page (spm_wr_req_page),
      .spm_req_wen  (spm_wr_req_wen),
      .spm_req_wdata(spm_wr_req_wdata),
      .spm_wr_err   (spm_wr_err),
      .op_drop      (op_drop),
      .done_valid   (wb_done_valid),
      .done_op      (wb_done_op),
      .done_limb    (wb_done_limb),
      .done_pass    (wb_done_pass),
      .wb_busy      (wb_busy),
      .err_residue  (wbuf_err)
  );

  assign spm_wr_req_write = 1'b1;

endmodule
