// Permutation unit: automorphisms, monomial multiplication and sample extraction on scratchpad limbs.
`include "lmf_defs.vh"
`include "lmf_perm_defs.vh"

module lmf_perm_top #(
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
    // A reissue reads the same sources and is given the same destination pages, so it runs as
    // issued.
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

    // scratchpad read port (SPM_P_PERM_RD)
    output wire                         spm_rd_req_valid,
    input  wire                         spm_rd_req_ready,
    output wire                         spm_rd_req_write,
    output wire [      `LMF_BANK_W-1:0] spm_rd_req_bank,
    output wire [      `LMF_PAGE_W-1:0] spm_rd_req_page,
    input  wire                         spm_rd_rsp_valid,
    input  wire [LANES*`LMF_LANE_W-1:0] spm_rd_rsp_rdata,

    // scratchpad write port (SPM_P_PERM_WR)
    output wire                         spm_wr_req_valid,
    input  wire                         spm_wr_req_ready,
    output wire                         spm_wr_req_write,
    output wire [      `LMF_BANK_W-1:0] spm_wr_req_bank,
    output wire [      `LMF_PAGE_W-1:0] spm_wr_req_page,
    output wire [            LANES-1:0] spm_wr_req_wen,
    output wire [LANES*`LMF_LANE_W-1:0] spm_wr_req_wdata,
    output wire [LANES*`LMF_PAGE_W-1:0] perm_wr_lane_page,
    input  wire                         spm_wr_err,

    // context kill
    input  wire                  kill_valid,
    input  wire [`LMF_CTX_W-1:0] kill_ctx,
    output wire                  kill_ack
);

  localparam LANE_LOG = $clog2(LANES);
  localparam ROW_W = `LMF_PERM_ROW_W(LANES);
  localparam PIDX_W = `LMF_PERM_PIDX_W(LANES);
  localparam TAG_W = `LMF_PERM_TAG_W(LANES);
  localparam IDX_W = `LMF_PERM_IDX_W;
  localparam TABLE_W = 2 * `LMF_PERM_PAGES_MAX(LANES) * `LMF_PAGE_W;
  localparam LANE_W = `LMF_LANE_W;
  localparam SLOT_W = LANE_W + TAG_W;
  localparam CNT_W = `LMF_CNT_W;

  /* verilator lint_off UNUSEDPARAM */
  // Each stage reads only its own fields of the row control.
  `include "lmf_perm_meta.vh"
  /* verilator lint_on UNUSEDPARAM */

  // OPERATION
  wire                        op_accept;
  wire                        op_start;
  wire                        op_stop;
  wire [      `LMF_TAG_W-1:0] op_tag;
  wire [           CNT_W-1:0] op_cnt;
  wire [                 3:0] op_rows_log;
  wire [                 2:0] op_shift;
  wire                        op_eval;
  wire                        op_coef;
  wire                        op_mono;
  wire                        op_sub;
  wire                        op_extract;
  wire [     `LMF_WORD_W-1:0] op_q;
  wire [                15:0] op_imm_low;
  wire [                15:0] op_c0;
  wire [        LANE_LOG-1:0] op_kappa;
  wire [        LANE_LOG-1:0] op_a_lane;
  wire [             ROW_W:0] op_a_row;
  wire [           LANES-3:0] net_ctrl;
  wire                        acc_clear;
  wire                        acc_step;
  wire [        LANE_LOG-1:0] acc_bit;
  wire [           IDX_W-1:0] acc_add_x;
  wire [        LANE_LOG+1:0] acc_add_y;
  wire                        op_k_three;
  wire [         4*IDX_W-1:0] op_row_steps;
  wire                        op_poison;

  // EXPONENT FETCH
  wire                        fetch_start;
  wire [                15:0] fetch_index;
  wire                        fetch_xlt_valid;
  wire [`LMF_BLOCK_IDX_W-1:0] fetch_xlt_block;
  wire                        fetch_rd_valid;
  wire [     `LMF_BANK_W-1:0] fetch_rd_bank;
  wire [     `LMF_PAGE_W-1:0] fetch_rd_page;
  wire                        fetch_done;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          LANE_W-1:0] fetch_word;  // poison and residue come out checked
  /* verilator lint_on UNUSEDSIGNAL */
  wire                        fetch_poison;
  wire                        fetch_residue_bad;
  wire                        fetch_xlt_failed;
  wire                        fetch_busy;
  wire                        main_xlt_valid;
  wire [      `LMF_TAG_W-1:0] main_xlt_tag;
  wire [     `LMF_OPND_W-1:0] main_xlt_opnd;
  wire [      `LMF_CNT_W-1:0] main_xlt_limb;
  wire [`LMF_BLOCK_IDX_W-1:0] main_xlt_block;
  wire                        main_rd_valid;
  wire [     `LMF_BANK_W-1:0] main_rd_bank;
  wire [     `LMF_PAGE_W-1:0] main_rd_page;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        fetch_rd_want;  // the read port is idle while the exponent is fetched
  /* verilator lint_on UNUSEDSIGNAL */

  // STATUS
  wire                        xlt_err;
  wire                        xlt_busy;
  wire                        gen_done;
  wire                        gen_busy;
  wire                        stage_busy;
  wire                        comb_err;
  wire                        comb_busy;
  wire                        wbuf_uncorr;
  wire                        wbuf_residue;
  wire                        wbuf_busy;

  // TABLES AND CREDITS
  wire [                 1:0] buf_ready;
  wire [         2*CNT_W-1:0] buf_limb;
  wire                        src_buf;
  wire [          PIDX_W-1:0] src_idx;
  wire [     `LMF_PAGE_W-1:0] src_page;
  wire [         TABLE_W-1:0] dst_table;
  wire [             CNT_W:0] gen_limb;
  wire [                 1:0] users_zero;
  wire                        users_dec;
  wire                        users_dec_parity;
  wire                        credit_ok;
  wire                        gen_credit_take;
  wire                        stage_credit_take;
  wire                        alloc_ok;
  wire [                 1:0] alloc_group;
  wire                        alloc;

  // DATAPATH
  wire                        rd_arrive;
  wire [          META_W-1:0] rd_meta;
  wire                        front_valid;
  wire [    LANES*SLOT_W-1:0] front_lanes;
  wire [          META_W-1:0] front_meta;
  wire                        net_valid;
  wire [    LANES*SLOT_W-1:0] net_lanes;
  wire [          META_W-1:0] net_meta;
  wire [    LANES*LANE_W-1:0] net_words;
  wire [     LANES*TAG_W-1:0] net_tags;
  wire                        rot_valid;
  wire [    LANES*LANE_W-1:0] rot_words;
  wire [     LANES*TAG_W-1:0] rot_tags;
  wire [          META_W-1:0] rot_meta;
  wire                        comb_valid;
  wire [    LANES*LANE_W-1:0] comb_words;
  wire [    LANES*PIDX_W-1:0] comb_pidx;
  wire [           LANES-1:0] comb_drop;
  wire [          META_W-1:0] comb_meta;
  reg  [    LANES*LANE_W-1:0] write_words;

  // OPERATIONS
  lmf_perm_ctrl #(
      .LANES(LANES)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .iss_valid(iss_valid),
      .iss_ready(iss_ready),
      .iss_uop(iss_uop),
      .iss_tag(iss_tag),
      .cpl_valid(cpl_valid),
      .cpl_tag(cpl_tag),
      .cpl_status(cpl_status),
      .kill_valid(kill_valid),
      .kill_ctx(kill_ctx),
      .kill_ack(kill_ack),
      .op_accept(op_accept),
      .op_start(op_start),
      .op_stop(op_stop),
      .op_tag(op_tag),
      .op_cnt(op_cnt),
      .op_rows_log(op_rows_log),
      .op_shift(op_shift),
      .op_eval(op_eval),
      .op_coef(op_coef),
      .op_mono(op_mono),
      .op_sub(op_sub),
      .op_extract(op_extract),
      .op_q(op_q),
      .op_imm_low(op_imm_low),
      .op_c0(op_c0),
      .op_kappa(op_kappa),
      .op_a_lane(op_a_lane),
      .op_a_row(op_a_row),
      .net_ctrl(net_ctrl),
      .op_poison(op_poison),
      .fetch_start(fetch_start),
      .fetch_index(fetch_index),
      .fetch_done(fetch_done),
      .fetch_word(fetch_word[`LMF_WORD_W-1:0]),
      .fetch_poison(fetch_poison),
      .fetch_residue_bad(fetch_residue_bad),
      .fetch_xlt_failed(fetch_xlt_failed),
      .acc_clear(acc_clear),
      .acc_step(acc_step),
      .acc_bit(acc_bit),
      .acc_add_x(acc_add_x),
      .acc_add_y(acc_add_y),
      .op_k_three(op_k_three),
      .op_row_steps(op_row_steps),
      .err_residue(comb_err || wbuf_residue),
      .err_uncorr(wbuf_uncorr),
      .xlt_err(xlt_err),
      .gen_done(gen_done),
      .busy(xlt_busy || gen_busy || stage_busy || net_valid || rot_valid || comb_busy || wbuf_busy)
  );

  // EXPONENT FETCH
  // The exponent is read before the operation reaches the translation and read sequencers, so
  // the fetch owns both ports while it runs.
  lmf_word_fetch #(
      .LANES(LANES)
  ) u_fetch (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (fetch_start),
      .start_index(fetch_index),
      .xlt_valid  (fetch_xlt_valid),
      .xlt_ready  (xlt_req_ready),
      .xlt_block  (fetch_xlt_block),
      .xlt_answer (xlt_rsp_valid),
      .xlt_pages  (xlt_rsp_pages),
      .xlt_err    (xlt_rsp_err),
      .rd_want    (fetch_rd_want),
      .rd_go      (1'b1),
      .rd_valid   (fetch_rd_valid),
      .rd_ready   (spm_rd_req_ready),
      .rd_bank    (fetch_rd_bank),
      .rd_page    (fetch_rd_page),
      .rd_data    (spm_rd_rsp_rdata),
      .done       (fetch_done),
      .word       (fetch_word),
      .poison     (fetch_poison),
      .residue_bad(fetch_residue_bad),
      .xlt_failed (fetch_xlt_failed),
      .busy       (fetch_busy)
  );

  assign xlt_req_valid = fetch_busy ? fetch_xlt_valid : main_xlt_valid;
  assign xlt_req_tag = fetch_busy ? op_tag : main_xlt_tag;
  assign xlt_req_opnd = fetch_busy ? `LMF_OPND_SRC1 : main_xlt_opnd;
  assign xlt_req_limb = fetch_busy ? {`LMF_CNT_W{1'b0}} : main_xlt_limb;
  assign xlt_req_block = fetch_busy ? fetch_xlt_block : main_xlt_block;
  assign spm_rd_req_valid = fetch_busy ? fetch_rd_valid : main_rd_valid;
  assign spm_rd_req_bank = fetch_busy ? fetch_rd_bank : main_rd_bank;
  assign spm_rd_req_page = fetch_busy ? fetch_rd_page : main_rd_page;

  // TRANSLATION
  lmf_perm_xlt #(
      .LANES(LANES)
  ) u_xlt (
      .clk          (clk),
      .rst_n        (rst_n),
      .op_accept    (op_accept),
      .op_stop      (op_stop),
      .op_tag       (op_tag),
      .op_cnt       (op_cnt),
      .op_rows_log  (op_rows_log),
      .op_extract   (op_extract),
      .gen_limb     (gen_limb),
      .users_zero   (users_zero),
      .xlt_req_valid(main_xlt_valid),
      .xlt_req_ready(xlt_req_ready && !fetch_busy),
      .xlt_req_tag  (main_xlt_tag),
      .xlt_req_opnd (main_xlt_opnd),
      .xlt_req_limb (main_xlt_limb),
      .xlt_req_block(main_xlt_block),
      .xlt_rsp_valid(xlt_rsp_valid && !fetch_busy),
      .xlt_rsp_pages(xlt_rsp_pages),
      .xlt_rsp_err  (xlt_rsp_err && !fetch_busy),
      .buf_ready    (buf_ready),
      .buf_limb     (buf_limb),
      .src_buf      (src_buf),
      .src_idx      (src_idx),
      .src_page     (src_page),
      .dst_table    (dst_table),
      .xlt_err      (xlt_err),
      .busy         (xlt_busy)
  );

  // READ SEQUENCE
  lmf_perm_gen #(
      .LANES(LANES)
  ) u_gen (
      .clk             (clk),
      .rst_n           (rst_n),
      .op_accept       (op_accept),
      .op_start        (op_start),
      .op_stop         (op_stop),
      .op_eval         (op_eval),
      .op_coef         (op_coef),
      .op_mono         (op_mono),
      .op_sub          (op_sub),
      .op_extract      (op_extract),
      .op_cnt          (op_cnt),
      .op_rows_log     (op_rows_log),
      .op_imm_low      (op_imm_low),
      .op_c0           (op_c0),
      .op_kappa        (op_kappa),
      .op_a_lane       (op_a_lane),
      .op_a_row        (op_a_row),
      .buf_ready       (buf_ready),
      .buf_limb        (buf_limb),
      .src_buf         (src_buf),
      .src_idx         (src_idx),
      .src_page        (src_page),
      .gen_limb        (gen_limb),
      .users_zero      (users_zero),
      .users_dec       (users_dec),
      .users_dec_parity(users_dec_parity),
      .credit_ok       (credit_ok),
      .credit_take     (gen_credit_take),
      .alloc_ok        (alloc_ok),
      .alloc_group     (alloc_group),
      .alloc           (alloc),
      .spm_req_valid   (main_rd_valid),
      .spm_req_ready   (spm_rd_req_ready && !fetch_busy),
      .spm_req_bank    (main_rd_bank),
      .spm_req_page    (main_rd_page),
      .spm_rsp_valid   (spm_rd_rsp_valid && !fetch_busy),
      .rd_arrive       (rd_arrive),
      .rd_meta         (rd_meta),
      .gen_done        (gen_done),
      .busy            (gen_busy)
  );

  // NETWORK INPUT
  lmf_perm_stage #(
      .LANES(LANES)
  ) u_stage (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_start    (op_start),
      .op_stop     (op_stop),
      .op_coef     (op_coef),
      .op_k_three  (op_k_three),
      .op_shift    (op_shift),
      .op_row_steps(op_row_steps),
      .acc_clear   (acc_clear),
      .acc_step    (acc_step),
      .acc_bit     (acc_bit),
      .acc_add_x   (acc_add_x),
      .acc_add_y   (acc_add_y),
      .rd_arrive   (rd_arrive),
      .rd_data     (spm_rd_rsp_rdata),
      .rd_meta     (rd_meta),
      .alloc_ok    (alloc_ok),
      .alloc_group (alloc_group),
      .alloc       (alloc),
      .credit_ok   (credit_ok),
      .credit_take (stage_credit_take),
      .front_valid (front_valid),
      .front_lanes (front_lanes),
      .front_meta  (front_meta),
      .busy        (stage_busy)
  );

  // LANE NETWORK
  lmf_perm_net #(
      .LANES     (LANES),
      .WIDTH     (SLOT_W),
      .META_WIDTH(META_W)
  ) u_net (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (front_valid),
      .in_lanes (front_lanes),
      .in_meta  (front_meta),
      .bitrev   (op_eval),
      .ctrl     (net_ctrl),
      .out_valid(net_valid),
      .out_lanes(net_lanes),
      .out_meta (net_meta)
  );

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_split
      assign net_words[lane*LANE_W+:LANE_W] = net_lanes[lane*SLOT_W+:LANE_W];
      assign net_tags[lane*TAG_W+:TAG_W] = net_lanes[lane*SLOT_W+LANE_W+:TAG_W];
    end
  endgenerate

  // ROTATOR
  lmf_perm_rot #(
      .LANES     (LANES),
      .WIDTH     (LANE_W),
      .SIDE_WIDTH(LANES * TAG_W),
      .META_WIDTH(META_W)
  ) u_rot (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (net_valid),
      .in_lanes (net_words),
      .in_side  (net_tags),
      .in_meta  (net_meta),
      .amount   (net_meta[M_ROT+:LANE_LOG]),
      .bitrev   (op_eval),
      .out_valid(rot_valid),
      .out_lanes(rot_words),
      .out_side (rot_tags),
      .out_meta (rot_meta)
  );

  // MERGE, NEGATION AND SUBTRACTION
  lmf_perm_comb #(
      .LANES(LANES)
  ) u_comb (
      .clk      (clk),
      .rst_n    (rst_n),
      .op_coef  (op_coef),
      .op_sub   (op_sub),
      .op_q     (op_q),
      .in_valid (rot_valid),
      .in_lanes (rot_words),
      .in_side  (rot_tags),
      .in_meta  (rot_meta),
      .out_valid(comb_valid),
      .out_lanes(comb_words),
      .out_pidx (comb_pidx),
      .out_drop (comb_drop),
      .out_meta (comb_meta),
      .err      (comb_err),
      .busy     (comb_busy)
  );

  // A poisoned exponent poisons every word the operation writes.
  integer word;

  always @* begin
    write_words = comb_words;
    for (word = 0; word < LANES; word = word + 1) begin
      write_words[word*LANE_W+LANE_W-1] = comb_words[word*LANE_W+LANE_W-1] || op_poison;
    end
  end

  // WRITE SIDE
  lmf_perm_wbuf #(
      .LANES(LANES)
  ) u_wbuf (
      .clk             (clk),
      .rst_n           (rst_n),
      .op_stop         (op_stop),
      .op_coef         (op_coef),
      .in_valid        (comb_valid),
      .in_lanes        (write_words),
      .in_pidx         (comb_pidx),
      .in_drop         (comb_drop),
      .in_meta         (comb_meta),
      .dst_table       (dst_table),
      .credit_ok       (credit_ok),
      .credit_take     (gen_credit_take || stage_credit_take),
      .users_dec       (users_dec),
      .users_dec_parity(users_dec_parity),
      .spm_req_valid   (spm_wr_req_valid),
      .spm_req_ready   (spm_wr_req_ready),
      .spm_req_bank    (spm_wr_req_bank),
      .spm_req_page    (spm_wr_req_page),
      .spm_req_wen     (spm_wr_req_wen),
      .spm_req_wdata   (spm_wr_req_wdata),
      .lane_page       (perm_wr_lane_page),
      .spm_wr_err      (spm_wr_err),
      .err_uncorr      (wbuf_uncorr),
      .err_residue     (wbuf_residue),
      .busy            (wbuf_busy)
  );

  assign spm_rd_req_write = 1'b0;
  assign spm_wr_req_write = 1'b1;

endmodule
