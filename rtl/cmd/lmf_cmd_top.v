// Command expander: turns descriptors into micro-operations from the loadable sequence store.
`include "lmf_defs.vh"
`include "lmf_cmd_defs.vh"

module lmf_cmd_top #(
    parameter LANES = 256
) (
    input wire clk,
    input wire rst_n,

    // register bus
    input  wire                        reg_wr_valid,
    input  wire                        reg_rd_valid,
    input  wire [`LMF_AXIL_ADDR_W-1:0] reg_addr,
    input  wire [`LMF_AXIL_DATA_W-1:0] reg_wdata,
    output wire [`LMF_AXIL_DATA_W-1:0] reg_rdata,

    // descriptors and parameters
    input  wire                               desc_valid,
    output wire                               desc_ready,
    input  wire [             `LMF_CTX_W-1:0] desc_ctx,
    input  wire [            `LMF_DESC_W-1:0] desc_data,
    output wire [              `LMF_CTXS-1:0] cmd_ctx_idle,
    input  wire                               prm_wr_valid,
    input  wire [             `LMF_CTX_W-1:0] prm_wr_ctx,
    input  wire [                        4:0] prm_wr_beat,
    input  wire [            `LMF_DESC_W-1:0] prm_wr_data,
    input  wire [`LMF_CTXS*4*`LMF_ADDR_W-1:0] ctx_window,

    // dispatch
    output wire                  disp_valid,
    input  wire                  disp_ready,
    output wire [`LMF_UOP_W-1:0] disp_uop,
    input  wire [ `LMF_CTXS-1:0] sb_ctx_credit,

    // kill and faults
    input  wire                    kill_valid,
    input  wire [  `LMF_CTX_W-1:0] kill_ctx,
    output wire                    kill_ack,
    output wire                    cmd_fault_valid,
    output wire [  `LMF_CTX_W-1:0] cmd_fault_ctx,
    output wire [`LMF_FAULT_W-1:0] cmd_fault_code,
    output wire [            31:0] cmd_fault_info
);

  localparam FIFO_DEPTH = 8;  // one pick per cycle across the seven stages plus dispatch
  localparam UOP_W = `LMF_UOP_W;
  localparam [4:0] HEADER_BEAT = 5'd0;

  // SEQUENCE STORE
  wire                                    host_busy;
  wire                                    line_rd_valid;
  wire [             `LMF_CMD_LINE_W-1:0] line_rd_line;
  wire [`LMF_CMD_COLUMNS*`LMF_WORD_W-1:0] line_rd_words;
  wire                                    line_rd_double;
  wire [          `LMF_CMD_DIR_IDX_W-1:0] dir_index;
  wire                                    dir_valid;
  wire [          `LMF_CMD_DESC_OP_W-1:0] dir_opcode;
  wire [             `LMF_CMD_LINE_W-1:0] dir_line;

  lmf_cmd_store u_store (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_wr_valid  (reg_wr_valid),
      .reg_rd_valid  (reg_rd_valid),
      .reg_addr      (reg_addr),
      .reg_wdata     (reg_wdata),
      .reg_rdata     (reg_rdata),
      .host_busy     (host_busy),
      .line_rd_valid (line_rd_valid),
      .line_rd_line  (line_rd_line),
      .line_rd_words (line_rd_words),
      .line_rd_double(line_rd_double),
      .dir_index     (dir_index),
      .dir_valid     (dir_valid),
      .dir_opcode    (dir_opcode),
      .dir_line      (dir_line)
  );

  // PARAMETER SLOTS
  wire                                      prm_rd_valid;
  wire [                    `LMF_CTX_W-1:0] prm_rd_ctx;
  wire [              `LMF_PRIME_IDX_W-1:0] prm_rd_prime;
  wire [`LMF_CMD_PRM_WORDS*`LMF_WORD_W-1:0] prm_rd_words;
  wire                                      prm_rd_double;
  wire [      `LMF_CTXS*`LMF_CMD_HDR_W-1:0] job_header;

  lmf_cmd_param u_param (
      .clk         (clk),
      .rst_n       (rst_n),
      .prm_wr_valid(prm_wr_valid),
      .prm_wr_ctx  (prm_wr_ctx),
      .prm_wr_beat (prm_wr_beat),
      .prm_wr_data (prm_wr_data),
      .rd_valid    (prm_rd_valid),
      .rd_ctx      (prm_rd_ctx),
      .rd_prime    (prm_rd_prime),
      .rd_words    (prm_rd_words),
      .rd_double   (prm_rd_double),
      .job_header  (job_header)
  );

  // PICK
  wire                                       header_load;
  wire [                     `LMF_CTX_W-1:0] header_ctx;
  wire [                `LMF_CMD_LINE_W-1:0] header_end;
  wire [                 `LMF_CMD_LOOPS-1:0] header_enable;
  wire [ `LMF_CMD_LOOPS*`LMF_CMD_LINE_W-1:0] header_first;
  wire [ `LMF_CMD_LOOPS*`LMF_CMD_LINE_W-1:0] header_last;
  wire [  `LMF_CMD_LOOPS*`LMF_CMD_IDX_W-1:0] header_limit;
  wire [                 `LMF_CMD_IDX_W-1:0] header_variable;
  wire [                 `LMF_CMD_IDX_W-1:0] header_bound;
  wire                                       header_tree;
  wire [              `LMF_CMD_GADGET_W-1:0] header_gadget;
  wire                                       end_valid;
  wire [                     `LMF_CTX_W-1:0] end_ctx;
  wire                                       end_push;
  wire                                       end_start;
  wire                                       end_fault;
  wire                                       head_valid;
  wire                                       head_stale;
  wire                                       pop;
  wire                                       discard;
  wire [                      `LMF_CTXS-1:0] stale;

  wire                                       p1_valid;
  wire [                     `LMF_CTX_W-1:0] p1_ctx;
  wire [                   `LMF_CMD_K_W-1:0] p1_kind;
  wire [                `LMF_CMD_LINE_W-1:0] p1_line;
  wire [             `LMF_CMD_DESC_OP_W-1:0] p1_opcode;
  wire [  `LMF_CMD_LOOPS*`LMF_CMD_IDX_W-1:0] p1_indices;
  wire [                 `LMF_CMD_IDX_W-1:0] p1_variable;
  wire [                 `LMF_CMD_IDX_W-1:0] p1_bound;
  wire [              `LMF_CMD_GADGET_W-1:0] p1_gadget;
  wire [`LMF_CMD_KEEP_WORDS*`LMF_CODE_W-1:0] p1_desc_code;

  lmf_cmd_select #(
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_select (
      .clk            (clk),
      .rst_n          (rst_n),
      .desc_valid     (desc_valid),
      .desc_ready     (desc_ready),
      .desc_ctx       (desc_ctx),
      .desc_data      (desc_data),
      .cmd_ctx_idle   (cmd_ctx_idle),
      .dir_index      (dir_index),
      .dir_valid      (dir_valid),
      .dir_opcode     (dir_opcode),
      .dir_line       (dir_line),
      .host_busy      (host_busy),
      .line_rd_valid  (line_rd_valid),
      .line_rd_line   (line_rd_line),
      .sb_ctx_credit  (sb_ctx_credit),
      .kill_valid     (kill_valid),
      .kill_ctx       (kill_ctx),
      .kill_ack       (kill_ack),
      .unblock_valid  (prm_wr_valid && (prm_wr_beat == HEADER_BEAT)),
      .unblock_ctx    (prm_wr_ctx),
      .header_load    (header_load),
      .header_ctx     (header_ctx),
      .header_end     (header_end),
      .header_enable  (header_enable),
      .header_first   (header_first),
      .header_last    (header_last),
      .header_limit   (header_limit),
      .header_variable(header_variable),
      .header_bound   (header_bound),
      .header_tree    (header_tree),
      .header_gadget  (header_gadget),
      .end_valid      (end_valid),
      .end_ctx        (end_ctx),
      .end_push       (end_push),
      .end_start      (end_start),
      .end_fault      (end_fault),
      .head_valid     (head_valid),
      .pop_valid      (pop),
      .discard        (discard),
      .head_ctx       (`LMF_UOP_CTX(disp_uop)),
      .stale          (stale),
      .p1_valid       (p1_valid),
      .p1_ctx         (p1_ctx),
      .p1_kind        (p1_kind),
      .p1_line        (p1_line),
      .p1_opcode      (p1_opcode),
      .p1_indices     (p1_indices),
      .p1_variable    (p1_variable),
      .p1_bound       (p1_bound),
      .p1_gadget      (p1_gadget),
      .p1_desc_code   (p1_desc_code)
  );

  // EXPANSION
  wire                          p4_valid;
  wire [        `LMF_CTX_W-1:0] p4_ctx;
  wire [      `LMF_CMD_K_W-1:0] p4_kind;
  wire [   `LMF_CMD_LINE_W-1:0] p4_line;
  wire [      `LMF_FAULT_W-1:0] p4_fault;
  wire [         `LMF_OP_W-1:0] p4_op;
  wire [        `LMF_CNT_W-1:0] p4_cnt;
  wire                          p4_cnt_ok;
  wire [       `LMF_LOGN_W-1:0] p4_logn;
  wire                          p4_from_job_end;
  wire [              4*17-1:0] p4_handles;
  wire [                  33:0] p4_pidx;
  wire [       `LMF_WORD_W-1:0] p4_imm;
  wire [       `LMF_ADDR_W-1:0] p4_addr_base;
  wire [       `LMF_WORD_W-1:0] p4_stride;
  wire [`LMF_CMD_X_VALUE_W-1:0] p4_addr_index;
  wire [    `LMF_CMD_SRC_W-1:0] p4_cnst_source;
  wire [       `LMF_WORD_W-1:0] p4_cnst_value;
  wire [        `LMF_RES_W-1:0] p4_cnst_res;
  wire [        `LMF_RES_W-1:0] p4_imm_res;
  wire [    `LMF_CMD_HDR_W-1:0] p4_job;
  wire                          p4_skip;

  lmf_cmd_expand u_expand (
      .clk            (clk),
      .rst_n          (rst_n),
      .kill_valid     (kill_valid),
      .kill_ctx       (kill_ctx),
      .p1_valid       (p1_valid),
      .p1_ctx         (p1_ctx),
      .p1_kind        (p1_kind),
      .p1_line        (p1_line),
      .p1_opcode      (p1_opcode),
      .p1_indices     (p1_indices),
      .p1_variable    (p1_variable),
      .p1_bound       (p1_bound),
      .p1_gadget      (p1_gadget),
      .p1_desc_code   (p1_desc_code),
      .line_words     (line_rd_words),
      .line_double    (line_rd_double),
      .job_header     (job_header),
      .header_load    (header_load),
      .header_ctx     (header_ctx),
      .header_end     (header_end),
      .header_enable  (header_enable),
      .header_first   (header_first),
      .header_last    (header_last),
      .header_limit   (header_limit),
      .header_variable(header_variable),
      .header_bound   (header_bound),
      .header_tree    (header_tree),
      .header_gadget  (header_gadget),
      .prm_rd_valid   (prm_rd_valid),
      .prm_rd_ctx     (prm_rd_ctx),
      .prm_rd_prime   (prm_rd_prime),
      .p4_valid       (p4_valid),
      .p4_ctx         (p4_ctx),
      .p4_kind        (p4_kind),
      .p4_line        (p4_line),
      .p4_fault       (p4_fault),
      .p4_op          (p4_op),
      .p4_cnt         (p4_cnt),
      .p4_cnt_ok      (p4_cnt_ok),
      .p4_logn        (p4_logn),
      .p4_from_job_end(p4_from_job_end),
      .p4_handles     (p4_handles),
      .p4_pidx        (p4_pidx),
      .p4_imm         (p4_imm),
      .p4_addr_base   (p4_addr_base),
      .p4_stride      (p4_stride),
      .p4_addr_index  (p4_addr_index),
      .p4_cnst_source (p4_cnst_source),
      .p4_cnst_value  (p4_cnst_value),
      .p4_cnst_res    (p4_cnst_res),
      .p4_imm_res     (p4_imm_res),
      .p4_job         (p4_job),
      .p4_skip        (p4_skip)
  );

  // CHECKS
  wire [UOP_W-1:0] push_uop;

  lmf_cmd_check #(
      .LANES(LANES)
  ) u_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .kill_valid     (kill_valid),
      .kill_ctx       (kill_ctx),
      .ctx_window     (ctx_window),
      .p4_valid       (p4_valid),
      .p4_ctx         (p4_ctx),
      .p4_kind        (p4_kind),
      .p4_line        (p4_line),
      .p4_fault       (p4_fault),
      .p4_op          (p4_op),
      .p4_cnt         (p4_cnt),
      .p4_cnt_ok      (p4_cnt_ok),
      .p4_logn        (p4_logn),
      .p4_from_job_end(p4_from_job_end),
      .p4_handles     (p4_handles),
      .p4_pidx        (p4_pidx),
      .p4_imm         (p4_imm),
      .p4_addr_base   (p4_addr_base),
      .p4_stride      (p4_stride),
      .p4_addr_index  (p4_addr_index),
      .p4_cnst_source (p4_cnst_source),
      .p4_cnst_value  (p4_cnst_value),
      .p4_cnst_res    (p4_cnst_res),
      .p4_imm_res     (p4_imm_res),
      .p4_job         (p4_job),
      .p4_skip        (p4_skip),
      .prm_words      (prm_rd_words),
      .prm_double     (prm_rd_double),
      .end_valid      (end_valid),
      .end_ctx        (end_ctx),
      .end_push       (end_push),
      .end_start      (end_start),
      .end_fault      (end_fault),
      .push_uop       (push_uop),
      .cmd_fault_valid(cmd_fault_valid),
      .cmd_fault_ctx  (cmd_fault_ctx),
      .cmd_fault_code (cmd_fault_code),
      .cmd_fault_info (cmd_fault_info)
  );

  // OUTPUT BUFFER
  // The pick holds a place for every operation in flight, so s_ready is never low at a push.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                            push_ready;
  wire [$clog2(FIFO_DEPTH+1)-1:0] buffer_count;
  /* verilator lint_on UNUSEDSIGNAL */

  lmf_fifo #(
      .WIDTH(UOP_W),
      .DEPTH(FIFO_DEPTH)
  ) u_buffer (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(end_push),
      .s_ready(push_ready),
      .s_data (push_uop),
      .m_valid(head_valid),
      .m_ready(disp_ready || discard),
      .m_data (disp_uop),
      .count  (buffer_count)
  );

  // A stale head belongs to a killed context and leaves without an offer.
  assign head_stale = stale[`LMF_UOP_CTX(disp_uop)];
  assign disp_valid = head_valid && !head_stale;
  assign discard = head_valid && head_stale;
  assign pop = disp_valid && disp_ready;

endmodule
