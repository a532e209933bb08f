// Bind stepper: takes one micro-operation per cycle and sends one control step per operand limb.
`include "lmf_defs.vh"
`include "lmf_mmu_defs.vh"

module lmf_mmu_bind #(
    parameter LANES = 256
) (
    input wire clk,
    input wire rst_n,

    input wire init_done,

    // scoreboard
    input  wire                  bind_valid,
    output wire                  bind_ready,
    input  wire [`LMF_TAG_W-1:0] bind_tag,
    // Prime constants, addresses and most of the immediate are for the units, not for binding.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`LMF_UOP_W-1:0] bind_uop,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                  result_valid,
    output wire [`LMF_TAG_W-1:0] result_tag,
    output wire                  result_err,
    output wire                  result_unmapped, // a source limb had no version

    input wire [`LMF_WINDOW*`LMF_MMU_SLOT_STATE_W-1:0] slot_state_flat,
    input wire [                        `LMF_CTXS-1:0] closing,

    // free version numbers
    input  wire                      vid_valid,
    input  wire [`LMF_MMU_VER_W-1:0] vid_version,
    output wire                      vid_pop,

    // control pipeline
    output wire                       step_valid,
    input  wire                       step_ready,
    output wire [`LMF_MMU_STEP_W-1:0] step,
    input  wire                       done_valid,
    input  wire                       done_err,
    input  wire                       done_unmapped,

    // slot record
    output wire                          open_valid,
    output wire [        `LMF_TAG_W-1:0] open_tag,
    output wire [        `LMF_CTX_W-1:0] open_ctx,
    output wire [       `LMF_LOGN_W-1:0] open_logn,
    output wire                          open_free,
    output wire [5*`LMF_MMU_COUNT_W-1:0] open_counts,
    output wire [     `LMF_HANDLE_W-1:0] open_dst,
    output wire [   `LMF_MMU_NEED_W-1:0] open_need,
    output wire                          bound_valid,
    output wire [        `LMF_TAG_W-1:0] bound_tag,
    output wire                          bound_err,

    // steps of this context are still to be sent
    output wire                  busy,
    output wire [`LMF_CTX_W-1:0] busy_ctx
);

  localparam CTX_W = `LMF_CTX_W;
  localparam TAG_W = `LMF_TAG_W;
  localparam HANDLE_W = `LMF_HANDLE_W;
  localparam LOGN_W = `LMF_LOGN_W;
  localparam PIDX_W = `LMF_PRIME_IDX_W;
  localparam COUNT_W = `LMF_MMU_COUNT_W;
  localparam NEED_W = `LMF_MMU_NEED_W;
  localparam STEP_W = `LMF_MMU_STEP_W;
  localparam STATE_W = `LMF_MMU_SLOT_STATE_W;
  localparam integer PAGE_WORDS_LOG = $clog2(4 * LANES);
  localparam [LOGN_W-1:0] PAGE_LOG = PAGE_WORDS_LOG[LOGN_W-1:0];

  // OPERAND SHAPES
  localparam [1:0] NONE = 2'd0;
  localparam [1:0] ONE = 2'd1;
  localparam [1:0] RUN = 2'd2;

  localparam [2:0] PH_SRC0 = 3'd0;
  localparam [2:0] PH_DST = 3'd3;
  localparam [2:0] PH_SCR = 3'd4;

  // HOLD QUEUE
  // Micro-operations that cannot start at once wait here, so bind_ready comes from a register. Four
  // places keep dispatch running while other steps share the control pipeline, as the sweep of a
  // closing context does.
  localparam HOLD_DEPTH = 4;
  localparam HOLD_W = TAG_W + `LMF_OP_W + CTX_W + LOGN_W + `LMF_CNT_W + 2 * PIDX_W + 4 * HANDLE_W;

  wire hold_valid;
  wire [HOLD_W-1:0] hold_data;
  wire hold_push;
  wire hold_pop;
  wire hold_room;
  wire [2:0] unused_hold_count;
  wire [HOLD_W-1:0] port_data = {
    bind_tag,
    `LMF_UOP_OP(bind_uop),
    `LMF_UOP_CTX(bind_uop),
    `LMF_UOP_LOGN(bind_uop),
    `LMF_UOP_CNT(bind_uop),
    `LMF_UOP_PIDX(bind_uop),
    bind_uop[`LMF_UOP_IMM_LSB+:PIDX_W],
    `LMF_UOP_SRC0(bind_uop),
    `LMF_UOP_SRC1(bind_uop),
    `LMF_UOP_SRC2(bind_uop),
    `LMF_UOP_DST(bind_uop)
  };

  lmf_fifo #(
      .WIDTH(HOLD_W),
      .DEPTH(HOLD_DEPTH)
  ) u_hold (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(hold_push),
      .s_ready(hold_room),
      .s_data (port_data),
      .m_valid(hold_valid),
      .m_ready(hold_pop),
      .m_data (hold_data),
      .count  (unused_hold_count)
  );

  wire [HOLD_W-1:0] src_data = hold_valid ? hold_data : port_data;
  wire [TAG_W-1:0] src_tag;
  wire [`LMF_OP_W-1:0] uop_op;
  wire [CTX_W-1:0] uop_ctx;
  wire [LOGN_W-1:0] uop_logn;
  wire [`LMF_CNT_W-1:0] uop_cnt;
  wire [PIDX_W-1:0] uop_pidx;
  wire [PIDX_W-1:0] uop_imm_pidx;
  wire [HANDLE_W-1:0] uop_src0;
  wire [HANDLE_W-1:0] uop_src1;
  wire [HANDLE_W-1:0] uop_src2;
  wire [HANDLE_W-1:0] uop_dst;

  assign {src_tag, uop_op, uop_ctx, uop_logn, uop_cnt, uop_pidx, uop_imm_pidx, uop_src0, uop_src1,
          uop_src2, uop_dst} = src_data;

  // DECODE
  wire [`LMF_OP_W-1:0] op = uop_op;
  reg [1:0] shape[0:4];
  reg is_free;
  reg is_bconv;

  always @* begin
    shape[0] = NONE;
    shape[1] = NONE;
    shape[2] = NONE;
    shape[3] = NONE;
    shape[4] = NONE;
    is_free  = 1'b0;
    is_bconv = 1'b0;
    case (op)
      `LMF_OP_ADD, `LMF_OP_SUB, `LMF_OP_MUL: begin
        shape[0] = RUN;
        shape[1] = RUN;
        shape[3] = RUN;
      end
      `LMF_OP_NEG, `LMF_OP_SMUL, `LMF_OP_COPY, `LMF_OP_SADD, `LMF_OP_AUTO_EVAL, `LMF_OP_AUTO_COEF,
      `LMF_OP_MONO, `LMF_OP_MONO_SUB, `LMF_OP_RDIV: begin
        shape[0] = RUN;
        shape[3] = RUN;
      end
      `LMF_OP_MAC: begin
        shape[0] = RUN;
        shape[1] = RUN;
        shape[2] = RUN;
        shape[3] = RUN;
      end
      `LMF_OP_MAC_BROADCAST: begin
        shape[0] = ONE;
        shape[1] = RUN;
        shape[2] = RUN;
        shape[3] = RUN;
      end
      `LMF_OP_MONO_INDIRECT, `LMF_OP_MONO_SUB_INDIRECT: begin
        shape[0] = RUN;
        shape[1] = ONE;
        shape[3] = RUN;
      end
      `LMF_OP_BCONV: begin
        shape[0] = ONE;
        shape[2] = ONE;
        shape[3] = ONE;
        is_bconv = 1'b1;
      end
      `LMF_OP_NTT_FWD, `LMF_OP_NTT_INV: begin
        shape[0] = RUN;
        shape[3] = RUN;
        shape[4] = RUN;
      end
      `LMF_OP_EXTRACT: begin
        shape[0] = ONE;
        shape[3] = ONE;
      end
      `LMF_OP_DECOMP, `LMF_OP_QREM: begin
        shape[0] = ONE;
        shape[3] = RUN;
      end
      `LMF_OP_LOAD, `LMF_OP_KEY_LOAD: begin
        shape[3] = RUN;
      end
      `LMF_OP_STORE: begin
        shape[0] = RUN;
      end
      `LMF_OP_FREE: begin
        shape[3] = RUN;
        is_free  = 1'b1;
      end
      default: begin
      end
    endcase
  end

  wire    [COUNT_W-1:0] run_limbs = {1'b0, uop_cnt} + 4'd1;
  wire                  shut = closing[uop_ctx];
  reg     [COUNT_W-1:0] count_of                           [0:4];
  reg     [        4:0] has;
  integer               k;

  always @* begin
    for (k = 0; k < 5; k = k + 1) begin
      count_of[k] = shut ? 4'd0 : (shape[k] == RUN) ? run_limbs : (shape[k] == ONE) ? 4'd1 : 4'd0;
      has[k] = (count_of[k] != 4'd0);
    end
  end

  // Pages per limb are 2^(LOGN - PAGE_LOG). A writer is charged for its destination and scratch limbs.
  wire [LOGN_W-1:0] page_shift = (uop_logn > PAGE_LOG) ? (uop_logn - PAGE_LOG) : {LOGN_W{1'b0}};
  wire [4:0] charged_limbs = (is_free ? 5'd0 : {1'b0, count_of[3]}) + {1'b0, count_of[4]};
  wire [NEED_W-1:0] need = {{(NEED_W - 5) {1'b0}}, charged_limbs} << page_shift;

  // CURRENT MICRO-OPERATION
  reg cur_valid_reg;
  reg cur_steps_reg;  // it has limbs to bind
  reg cur_first_reg;
  reg [TAG_W-1:0] tag_reg;
  reg [CTX_W-1:0] ctx_reg;
  reg [LOGN_W-1:0] logn_reg;
  reg [PIDX_W-1:0] pidx_reg;
  reg [PIDX_W-1:0] imm_pidx_reg;
  reg is_bconv_reg;
  reg is_free_reg;
  reg [HANDLE_W-1:0] base_reg[0:3];
  reg [COUNT_W-1:0] count_reg[0:4];
  reg [2:0] phase_reg;
  reg [2:0] limb_reg;

  // first phase with limbs, and the one after the current phase
  function [2:0] first_phase;
    input [4:0] mask;
    integer p;
    begin
      first_phase = 3'd5;
      for (p = 4; p >= 0; p = p - 1) begin
        if (mask[p]) first_phase = p[2:0];
      end
    end
  endfunction

  reg [4:0] later_mask;
  always @* begin
    for (k = 0; k < 5; k = k + 1) begin
      later_mask[k] = (k > phase_reg) && (count_reg[k] != 4'd0);
    end
  end

  wire [2:0] next_phase = first_phase(later_mask);
  wire last_limb = ({1'b0, limb_reg} + 4'd1) == count_reg[phase_reg];
  wire needs_version = (phase_reg == PH_SCR) || ((phase_reg == PH_DST) && !is_free_reg);
  wire stepping = cur_valid_reg && cur_steps_reg && (!needs_version || vid_valid);
  wire fire = stepping && step_ready;
  wire last_step = last_limb && (next_phase == 3'd5);

  // A micro-operation with nothing to bind still spends one cycle here, so that its result takes
  // the same path and the same latency as the last step of any other.
  wire advance = cur_valid_reg && (!cur_steps_reg || fire);
  wire advance_last = advance && (!cur_steps_reg || last_step);

  // START
  wire [STATE_W-1:0] tag_state = slot_state_flat[src_tag*STATE_W+:STATE_W];
  wire src_valid = hold_valid || (bind_valid && hold_room);
  wire start = src_valid && init_done && (tag_state == `LMF_MMU_SLOT_FREE) &&
      (!cur_valid_reg || advance_last);
  wire transfer = bind_valid && hold_room;

  assign hold_push = transfer && !(start && !hold_valid);
  assign hold_pop  = start && hold_valid;

  // STEP
  reg [STEP_W-1:0] step_word;
  always @* begin
    step_word = {STEP_W{1'b0}};
    `LMF_MMU_STEP_CTX(step_word) = ctx_reg;
    `LMF_MMU_STEP_SLOT(step_word) = tag_reg;
    `LMF_MMU_STEP_OPND(step_word) = phase_reg;
    `LMF_MMU_STEP_LIMB(step_word) = limb_reg;
    `LMF_MMU_STEP_LOGN(step_word) = logn_reg;
    `LMF_MMU_STEP_PIDX(step_word) = pidx_reg;
    `LMF_MMU_STEP_VER(step_word) = vid_version;
    `LMF_MMU_STEP_FREE(step_word) = is_free_reg;
    if (phase_reg == PH_SCR) begin
      `LMF_MMU_STEP_KIND(step_word) = `LMF_MMU_B_SCR;
    end else if (phase_reg == PH_DST) begin
      `LMF_MMU_STEP_KIND(step_word)   = `LMF_MMU_B_DST;
      `LMF_MMU_STEP_HANDLE(step_word) = base_reg[3] + {5'd0, limb_reg};
    end else begin
      `LMF_MMU_STEP_KIND(step_word)   = `LMF_MMU_B_SRC;
      `LMF_MMU_STEP_HANDLE(step_word) = base_reg[phase_reg[1:0]] + {5'd0, limb_reg};
      if (is_bconv_reg && (phase_reg == PH_SRC0)) `LMF_MMU_STEP_PIDX(step_word) = imm_pidx_reg;
    end
  end

  assign step_valid = stepping;
  assign step       = step_word;
  assign vid_pop    = fire && needs_version;

  // SEQUENCE
  always @(posedge clk) begin
    if (!rst_n) begin
      cur_valid_reg <= 1'b0;
      cur_steps_reg <= 1'b0;
      cur_first_reg <= 1'b0;
      tag_reg       <= {TAG_W{1'b0}};
      ctx_reg       <= {CTX_W{1'b0}};
      logn_reg      <= {LOGN_W{1'b0}};
      pidx_reg      <= {PIDX_W{1'b0}};
      imm_pidx_reg  <= {PIDX_W{1'b0}};
      is_bconv_reg  <= 1'b0;
      is_free_reg   <= 1'b0;
      phase_reg     <= PH_SRC0;
      limb_reg      <= 3'd0;
      for (k = 0; k < 4; k = k + 1) base_reg[k] <= {HANDLE_W{1'b0}};
      for (k = 0; k < 5; k = k + 1) count_reg[k] <= {COUNT_W{1'b0}};
    end else if (start) begin
      cur_valid_reg <= 1'b1;
      cur_steps_reg <= (has != 5'd0);
      cur_first_reg <= 1'b1;
      tag_reg       <= src_tag;
      ctx_reg       <= uop_ctx;
      logn_reg      <= uop_logn;
      pidx_reg      <= uop_pidx;
      imm_pidx_reg  <= uop_imm_pidx;
      is_bconv_reg  <= is_bconv;
      is_free_reg   <= is_free;
      base_reg[0]   <= uop_src0;
      base_reg[1]   <= uop_src1;
      base_reg[2]   <= uop_src2;
      base_reg[3]   <= uop_dst;
      for (k = 0; k < 5; k = k + 1) count_reg[k] <= count_of[k];
      phase_reg <= first_phase(has);
      limb_reg  <= 3'd0;
    end else if (advance_last) begin
      cur_valid_reg <= 1'b0;
    end else if (fire) begin
      cur_first_reg <= 1'b0;
      if (last_limb) begin
        phase_reg <= next_phase;
        limb_reg  <= 3'd0;
      end else begin
        limb_reg <= limb_reg + 3'd1;
      end
    end
  end

  // RESULTS
  // A step's result comes back from stage 1 two cycles after it was taken. Markers follow each
  // step along, so errors gather per micro-operation. The bound state and the bind table copy of
  // the translation ports both land one cycle after the last result, and the scoreboard is told
  // one cycle after that.
  reg              mark1_valid_reg;
  reg              mark1_step_reg;
  reg              mark1_first_reg;
  reg              mark1_last_reg;
  reg  [TAG_W-1:0] mark1_tag_reg;
  reg              mark2_valid_reg;
  reg              mark2_step_reg;
  reg              mark2_first_reg;
  reg              mark2_last_reg;
  reg  [TAG_W-1:0] mark2_tag_reg;
  reg              err_reg;
  reg              unmapped_reg;
  reg              bound_valid_reg;
  reg  [TAG_W-1:0] bound_tag_reg;
  reg              bound_err_reg;
  reg              bound_unmapped_reg;
  reg              result_valid_reg;
  reg  [TAG_W-1:0] result_tag_reg;
  reg              result_err_reg;
  reg              result_unmapped_reg;

  wire             mark2_err = mark2_step_reg && done_valid && done_err;
  wire             mark2_unmapped = mark2_step_reg && done_valid && done_unmapped;
  wire             err_sum = (!mark2_first_reg && err_reg) || mark2_err;
  wire             unmapped_sum = (!mark2_first_reg && unmapped_reg) || mark2_unmapped;

  always @(posedge clk) begin
    if (!rst_n) begin
      mark1_valid_reg     <= 1'b0;
      mark1_step_reg      <= 1'b0;
      mark1_first_reg     <= 1'b0;
      mark1_last_reg      <= 1'b0;
      mark1_tag_reg       <= {TAG_W{1'b0}};
      mark2_valid_reg     <= 1'b0;
      mark2_step_reg      <= 1'b0;
      mark2_first_reg     <= 1'b0;
      mark2_last_reg      <= 1'b0;
      mark2_tag_reg       <= {TAG_W{1'b0}};
      err_reg             <= 1'b0;
      unmapped_reg        <= 1'b0;
      bound_valid_reg     <= 1'b0;
      bound_tag_reg       <= {TAG_W{1'b0}};
      bound_err_reg       <= 1'b0;
      bound_unmapped_reg  <= 1'b0;
      result_valid_reg    <= 1'b0;
      result_tag_reg      <= {TAG_W{1'b0}};
      result_err_reg      <= 1'b0;
      result_unmapped_reg <= 1'b0;
    end else begin
      mark1_valid_reg <= advance;
      mark1_step_reg  <= fire;
      mark1_first_reg <= cur_first_reg;
      mark1_last_reg  <= advance_last;
      mark1_tag_reg   <= tag_reg;
      mark2_valid_reg <= mark1_valid_reg;
      mark2_step_reg  <= mark1_step_reg;
      mark2_first_reg <= mark1_first_reg;
      mark2_last_reg  <= mark1_last_reg;
      mark2_tag_reg   <= mark1_tag_reg;
      if (mark2_valid_reg) begin
        err_reg      <= err_sum;
        unmapped_reg <= unmapped_sum;
      end

      bound_valid_reg     <= mark2_valid_reg && mark2_last_reg;
      bound_tag_reg       <= mark2_tag_reg;
      bound_err_reg       <= err_sum;
      bound_unmapped_reg  <= unmapped_sum;
      result_valid_reg    <= bound_valid_reg;
      result_tag_reg      <= bound_tag_reg;
      result_err_reg      <= bound_valid_reg && bound_err_reg;
      result_unmapped_reg <= bound_unmapped_reg;
    end
  end

  assign bind_ready      = hold_room;
  assign result_valid    = result_valid_reg;
  assign result_tag      = result_tag_reg;
  assign result_err      = result_err_reg;
  assign result_unmapped = result_unmapped_reg;

  // SLOT RECORD
  reg [5*COUNT_W-1:0] counts_packed;
  always @* begin
    for (k = 0; k < 5; k = k + 1) counts_packed[k*COUNT_W+:COUNT_W] = count_of[k];
  end

  assign open_valid  = start;
  assign open_tag    = src_tag;
  assign open_ctx    = uop_ctx;
  assign open_logn   = uop_logn;
  assign open_free   = is_free;
  assign open_counts = counts_packed;
  assign open_dst    = uop_dst;
  assign open_need   = need;
  assign bound_valid = bound_valid_reg;
  assign bound_tag   = bound_tag_reg;
  assign bound_err   = bound_err_reg;

  assign busy        = cur_valid_reg && cur_steps_reg;
  assign busy_ctx    = ctx_reg;

endmodule
