// Operation control of the permutation unit: issue, per-operation constants, status and kill.
`include "lmf_defs.vh"
`include "lmf_perm_defs.vh"

module lmf_perm_ctrl #(
    parameter LANES = 256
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

    // context kill
    input  wire                  kill_valid,
    input  wire [`LMF_CTX_W-1:0] kill_ctx,
    output wire                  kill_ack,

    // running operation
    output wire                            op_accept,
    output wire                            op_start,
    output wire                            op_stop,
    output wire [          `LMF_TAG_W-1:0] op_tag,
    output wire [          `LMF_CNT_W-1:0] op_cnt,
    output wire [                     3:0] op_rows_log,
    output wire [                     2:0] op_shift,
    output wire                            op_eval,
    output wire                            op_coef,
    output wire                            op_mono,
    output wire                            op_sub,
    output wire                            op_extract,
    output wire [         `LMF_WORD_W-1:0] op_q,
    output wire [                    15:0] op_imm_low,
    output wire [                    15:0] op_c0,
    output wire [       $clog2(LANES)-1:0] op_kappa,
    output wire [       $clog2(LANES)-1:0] op_a_lane,
    output wire [`LMF_PERM_ROW_W(LANES):0] op_a_row,
    output wire [               LANES-3:0] net_ctrl,
    output wire                            op_poison,

    // exponent word of the indirect monomials
    output wire                   fetch_start,
    output wire [           15:0] fetch_index,
    input  wire                   fetch_done,
    input  wire [`LMF_WORD_W-1:0] fetch_word,
    input  wire                   fetch_poison,
    input  wire                   fetch_residue_bad,
    input  wire                   fetch_xlt_failed,

    // coefficient-form constants and lane accumulator setup
    output wire                         acc_clear,
    output wire                         acc_step,
    output wire [    $clog2(LANES)-1:0] acc_bit,
    output wire [  `LMF_PERM_IDX_W-1:0] acc_add_x,
    output wire [    $clog2(LANES)+1:0] acc_add_y,
    output wire                         op_k_three,
    output wire [4*`LMF_PERM_IDX_W-1:0] op_row_steps,

    // status
    input wire err_residue,
    input wire err_uncorr,
    input wire xlt_err,
    input wire gen_done,
    input wire busy
);

  localparam LANE_LOG = $clog2(LANES);
  localparam ROW_W = `LMF_PERM_ROW_W(LANES);
  localparam IDX_W = `LMF_PERM_IDX_W;
  localparam Y_W = LANE_LOG + 2;
  localparam [`LMF_LOGN_W-1:0] LOGN_MIN = `LMF_LOGN_MIN;
  localparam [`LMF_LOGN_W-1:0] LOGN_MAX = `LMF_LOGN_MAX;
  localparam [`LMF_LOGN_W-1:0] LANE_LOG_BITS = LANE_LOG[`LMF_LOGN_W-1:0];
  localparam [LANE_LOG-1:0] LANE_LAST = {LANE_LOG{1'b1}};
  localparam [LANE_LOG-1:0] LANE_ONE = {{(LANE_LOG - 1) {1'b0}}, 1'b1};
  localparam STEP_W = 4;
  localparam [STEP_W-1:0] SETUP_LAST = LANE_LOG_BITS[STEP_W-1:0] + 1'b1;
  localparam [STEP_W-1:0] NEWTON_STEPS = 2;

  // STATES
  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_SETUP = 3'd1;
  localparam [2:0] S_RUN = 3'd2;
  localparam [2:0] S_DONE = 3'd3;
  localparam [2:0] S_FETCH = 3'd4;

  reg  [              2:0] state_reg;
  reg  [              2:0] state_next;
  reg  [       STEP_W-1:0] step_reg;
  reg                      iss_ready_reg;
  reg                      cpl_valid_reg;
  reg  [`LMF_STATUS_W-1:0] cpl_status_reg;
  reg                      kill_ack_reg;
  reg                      start_reg;

  // OPERATION FIELDS
  reg  [   `LMF_CTX_W-1:0] ctx_reg;
  reg  [   `LMF_TAG_W-1:0] tag_reg;
  reg  [   `LMF_CNT_W-1:0] cnt_reg;
  reg                      poison_reg;
  reg  [  `LMF_WORD_W-1:0] q_reg;
  reg                      eval_reg;
  reg                      coef_reg;
  reg                      mono_reg;
  reg                      sub_reg;
  reg                      extract_reg;
  reg  [              3:0] rows_log_reg;
  reg  [              2:0] shift_reg;
  reg  [             15:0] imm_low_reg;
  reg  [             15:0] c0_reg;
  reg  [     LANE_LOG-1:0] k_lane_reg;
  reg  [     LANE_LOG-1:0] kappa_reg;
  reg  [     LANE_LOG-1:0] a_lane_reg;
  reg  [          ROW_W:0] a_row_reg;
  reg  [        LANES-3:0] net_ctrl_reg;
  reg                      k_three_reg;
  reg  [        IDX_W-1:0] row_step_reg;

  // ACCUMULATOR SETUP
  reg  [        IDX_W-1:0] add_x_reg;
  reg  [          Y_W-1:0] add_y_reg;
  reg  [     LANE_LOG-1:0] bit_reg;

  // STATUS
  reg                      killed_reg;
  reg                      uncorr_reg;
  reg                      residue_reg;
  reg                      xlt_failed_reg;

  wire                     accept;
  wire [    `LMF_OP_W-1:0] iss_op;
  wire [  `LMF_LOGN_W-1:0] iss_logn;
  wire [  `LMF_WORD_W-1:0] iss_imm;
  wire                     iss_auto;
  wire                     iss_indirect;
  wire                     direct_start;
  wire                     fetch_go;
  wire                     load_imm;
  wire [  `LMF_WORD_W-1:0] sel_imm;
  wire [              2:0] sel_shift;
  wire                     iss_known;
  wire                     iss_valid_params;
  wire                     iss_killed;
  wire [  `LMF_LOGN_W-1:0] iss_shift;
  wire [             15:0] iss_word_mask;
  wire [        IDX_W-1:0] iss_k;
  wire [        IDX_W-1:0] iss_k_scaled;
  wire [  `LMF_LOGN_W-1:0] iss_rows_log;
  wire [     LANE_LOG-1:0] kappa_next;
  wire                     running;
  wire                     finish;
  wire [`LMF_STATUS_W-1:0] status;
  wire                     live_next;
  wire [   `LMF_CTX_W-1:0] ctx_next;

  /* verilator lint_off UNUSEDSIGNAL */
  // Handles, MU, QINV, CNST, ADDR and STRIDE are not used by this unit. Only the low 17 bits of
  // the immediate or exponent word matter, and the upper bits of the shift and row count only for
  // refused degrees.
  wire [   `LMF_UOP_W-1:0] uop_unused = iss_uop;
  wire [  `LMF_WORD_W-1:0] imm_unused = iss_imm;
  wire [  `LMF_WORD_W-1:0] sel_unused = sel_imm;
  wire [        IDX_W-1:0] k_unused = iss_k;
  wire [  `LMF_LOGN_W-1:0] shift_unused = iss_shift;
  wire [  `LMF_LOGN_W-1:0] rows_log_unused = iss_rows_log;
  /* verilator lint_on UNUSEDSIGNAL */

  // DECODE
  assign accept = iss_valid && iss_ready_reg;
  assign iss_op = `LMF_UOP_OP(iss_uop);
  assign iss_logn = `LMF_UOP_LOGN(iss_uop);
  assign iss_imm = `LMF_UOP_IMM(iss_uop);
  assign iss_auto = (iss_op == `LMF_OP_AUTO_EVAL) || (iss_op == `LMF_OP_AUTO_COEF);
  assign iss_indirect = (iss_op == `LMF_OP_MONO_INDIRECT) || (iss_op == `LMF_OP_MONO_SUB_INDIRECT);
  assign iss_known = iss_auto || (iss_op == `LMF_OP_MONO) || (iss_op == `LMF_OP_MONO_SUB)
      || (iss_op == `LMF_OP_EXTRACT) || iss_indirect;
  assign iss_valid_params = iss_known && (iss_logn >= LOGN_MIN) && (iss_logn <= LOGN_MAX)
      && !(iss_auto && !iss_imm[0]);
  assign iss_killed = kill_valid && (`LMF_UOP_CTX(iss_uop) == kill_ctx);

  // An index modulo 2N is kept shifted up to 17 bits, so a wrap at any degree is a plain
  // overflow and its sign is always bit 16.
  assign iss_shift = LOGN_MAX - iss_logn;
  assign iss_rows_log = iss_logn - LANE_LOG_BITS;
  assign iss_word_mask = 16'hffff >> iss_shift[2:0];

  // INDIRECT EXPONENT
  // An indirect monomial reads its exponent word first. The immediate fields are then loaded from
  // that word exactly as MONO loads them from IMM, and the sequencers start only after it.
  assign direct_start = accept && iss_valid_params && !iss_killed && !iss_indirect;
  assign fetch_go = (state_reg == S_FETCH) && fetch_done && !killed_reg && !fetch_xlt_failed
      && !fetch_residue_bad;
  assign load_imm = accept || fetch_go;
  assign sel_imm = fetch_go ? fetch_word : iss_imm;
  assign sel_shift = fetch_go ? shift_reg : iss_shift[2:0];
  assign iss_k = sel_imm[IDX_W-1:0] & ({IDX_W{1'b1}} >> sel_shift);
  assign iss_k_scaled = sel_imm[IDX_W-1:0] << sel_shift;

  // INVERSE OF K MODULO LANES
  // Two Newton steps x = x (2 - k x) from x = k are exact to 12 bits, since k k = 1 mod 8.
  assign kappa_next = kappa_reg * (LANE_ONE + LANE_ONE - k_lane_reg * kappa_reg);

  // STATE
  assign running = (state_reg == S_RUN);
  assign finish = running && gen_done && !busy;

  always @* begin
    state_next = state_reg;
    case (state_reg)
      S_IDLE: begin
        if (accept) begin
          if (!iss_valid_params || iss_killed) state_next = S_DONE;
          else state_next = iss_indirect ? S_FETCH : S_SETUP;
        end
      end
      S_FETCH: begin
        if (fetch_done) state_next = fetch_go ? S_SETUP : S_DONE;
      end
      S_SETUP: begin
        if (step_reg == SETUP_LAST) state_next = S_RUN;
      end
      S_RUN: begin
        if (finish) state_next = S_DONE;
      end
      default: state_next = S_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= S_IDLE;
      step_reg <= {STEP_W{1'b0}};
      iss_ready_reg <= 1'b0;
      start_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      iss_ready_reg <= (state_next == S_IDLE);
      start_reg <= (state_reg == S_SETUP) && (state_next == S_RUN);
      if (state_reg == S_SETUP) step_reg <= step_reg + 1'b1;
      else step_reg <= {STEP_W{1'b0}};
    end
  end

  // OPERATION REGISTERS
  always @(posedge clk) begin
    if (accept) begin
      ctx_reg <= `LMF_UOP_CTX(iss_uop);
      tag_reg <= iss_tag;
      cnt_reg <= `LMF_UOP_CNT(iss_uop);
      q_reg <= `LMF_UOP_Q(iss_uop);
      eval_reg <= (iss_op == `LMF_OP_AUTO_EVAL);
      coef_reg <= (iss_op == `LMF_OP_AUTO_COEF);
      mono_reg <= (iss_op == `LMF_OP_MONO) || (iss_op == `LMF_OP_MONO_SUB) || iss_indirect;
      sub_reg <= (iss_op == `LMF_OP_MONO_SUB) || (iss_op == `LMF_OP_MONO_SUB_INDIRECT);
      extract_reg <= (iss_op == `LMF_OP_EXTRACT);
      rows_log_reg <= iss_rows_log[3:0];
      shift_reg <= iss_shift[2:0];
    end
    if (load_imm) begin
      imm_low_reg <= sel_imm[15:0] & (16'hffff >> sel_shift);
      c0_reg <= iss_k[16:1] << sel_shift;
      k_lane_reg <= sel_imm[LANE_LOG-1:0];
      a_lane_reg <= sel_imm[LANE_LOG-1:0];
      a_row_reg <= iss_k[IDX_W-1:LANE_LOG];
      k_three_reg <= sel_imm[1];
      row_step_reg <= iss_k_scaled << LANE_LOG;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      if (iss_op == `LMF_OP_EXTRACT) kappa_reg <= LANE_LAST;
      else if (iss_auto) kappa_reg <= iss_imm[LANE_LOG-1:0];
      else kappa_reg <= LANE_ONE;
    end else if (state_reg == S_SETUP && eval_reg && step_reg < NEWTON_STEPS) begin
      kappa_reg <= kappa_next;
    end
  end

  // NETWORK CONTROLS
  // Stage b of the network swaps the pair whose lower lane bits are x when bit b of kappa * x is
  // set, which moves lane p to lane kappa * p.
  genvar stage;
  genvar low;
  generate
    for (stage = 1; stage < LANE_LOG; stage = stage + 1) begin : g_ctrl_stage
      for (low = 0; low < (1 << stage); low = low + 1) begin : g_ctrl_low
        localparam [LANE_LOG-1:0] LOW = low;
        wire [LANE_LOG-1:0] product = kappa_reg * LOW;
        always @(posedge clk) begin
          net_ctrl_reg[(1<<stage)-2+low] <= |(product & (LANE_ONE << stage));
        end
      end
    end
  endgenerate

  // ACCUMULATOR SETUP
  always @(posedge clk) begin
    if (load_imm) begin
      add_x_reg <= iss_k_scaled;
      add_y_reg <= sel_imm[Y_W-1:0];
      bit_reg   <= LANE_ONE;
    end else if (state_reg == S_SETUP && step_reg != {STEP_W{1'b0}}) begin
      add_x_reg <= add_x_reg << 1;
      add_y_reg <= add_y_reg << 1;
      bit_reg   <= bit_reg << 1;
    end
  end

  // STATUS
  always @(posedge clk) begin
    if (!rst_n) begin
      killed_reg <= 1'b0;
      uncorr_reg <= 1'b0;
      residue_reg <= 1'b0;
      xlt_failed_reg <= 1'b0;
      poison_reg <= 1'b0;
    end else if (accept) begin
      killed_reg <= iss_killed;
      uncorr_reg <= !iss_valid_params;
      residue_reg <= 1'b0;
      xlt_failed_reg <= 1'b0;
      poison_reg <= 1'b0;
    end else if (state_reg != S_IDLE) begin
      if (kill_valid && kill_ctx == ctx_reg) killed_reg <= 1'b1;
      if (err_uncorr || xlt_err) uncorr_reg <= 1'b1;
      if (xlt_err) xlt_failed_reg <= 1'b1;
      if (err_residue) residue_reg <= 1'b1;
      if (state_reg == S_FETCH && fetch_done) begin
        if (fetch_xlt_failed || fetch_poison) uncorr_reg <= 1'b1;
        if (fetch_residue_bad) residue_reg <= 1'b1;
        poison_reg <= fetch_poison;
      end
    end
  end

  assign status = killed_reg ?
      `LMF_ST_ABORTED
      : uncorr_reg ? `LMF_ST_UNCORR : residue_reg ? `LMF_ST_RESIDUE : `LMF_ST_CLEAN;

  // COMPLETION
  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_valid_reg <= 1'b0;
    end else begin
      cpl_valid_reg <= (state_reg == S_DONE);
    end
  end

  always @(posedge clk) begin
    if (state_reg == S_DONE) cpl_status_reg <= status;
  end

  // KILL ACKNOWLEDGE
  // The acknowledge follows the completion of an operation of the killed context by one cycle.
  assign ctx_next  = accept ? `LMF_UOP_CTX(iss_uop) : ctx_reg;
  assign live_next = (state_next != S_IDLE) || (state_reg == S_DONE);

  always @(posedge clk) begin
    if (!rst_n) begin
      kill_ack_reg <= 1'b0;
    end else begin
      kill_ack_reg <= kill_valid && !(live_next && ctx_next == kill_ctx);
    end
  end

  // OUTPUTS
  assign iss_ready = iss_ready_reg;
  assign cpl_valid = cpl_valid_reg;
  assign cpl_tag = tag_reg;
  assign cpl_status = cpl_status_reg;
  assign kill_ack = kill_ack_reg;

  assign op_accept = direct_start || fetch_go;
  assign op_start = start_reg;
  assign op_stop = killed_reg || xlt_failed_reg;
  assign op_tag = tag_reg;
  assign op_cnt = cnt_reg;
  assign op_rows_log = rows_log_reg;
  assign op_shift = shift_reg;
  assign op_eval = eval_reg;
  assign op_coef = coef_reg;
  assign op_mono = mono_reg;
  assign op_sub = sub_reg;
  assign op_extract = extract_reg;
  assign op_q = q_reg;
  assign op_imm_low = imm_low_reg;
  assign op_c0 = c0_reg;
  assign op_kappa = kappa_reg;
  assign op_a_lane = a_lane_reg;
  assign op_a_row = a_row_reg;
  assign net_ctrl = net_ctrl_reg;
  assign op_poison = poison_reg;
  assign fetch_start = accept && iss_valid_params && !iss_killed && iss_indirect;
  assign fetch_index = iss_imm[15:0] & iss_word_mask;

  assign acc_clear = (state_reg == S_SETUP) && (step_reg == {STEP_W{1'b0}});
  assign acc_step = (state_reg == S_SETUP) && (step_reg != {STEP_W{1'b0}})
      && (step_reg <= LANE_LOG_BITS[STEP_W-1:0]);
  assign acc_bit = bit_reg;
  assign acc_add_x = add_x_reg;
  assign acc_add_y = add_y_reg;
  assign op_k_three = k_three_reg;
  assign op_row_steps = {
    row_step_reg + (row_step_reg << 1), row_step_reg << 1, row_step_reg, {IDX_W{1'b0}}
  };

endmodule
