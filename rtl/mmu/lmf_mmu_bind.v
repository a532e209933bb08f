// Bind stepper: turns a dispatched micro-operation into one control step per operand limb.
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
    output wire                  bind_err,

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

    // a bind of this context is under way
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

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_STEP = 3'd1;
  localparam [2:0] S_DRAIN = 3'd2;
  localparam [2:0] S_SETTLE = 3'd3;
  localparam [2:0] S_READY = 3'd4;

  // DECODE
  wire [`LMF_OP_W-1:0] op = `LMF_UOP_OP(bind_uop);
  reg  [          1:0] shape                      [0:4];
  reg                  is_free;
  reg                  is_bconv;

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

  wire    [  CTX_W-1:0] uop_ctx = `LMF_UOP_CTX(bind_uop);
  wire    [ LOGN_W-1:0] uop_logn = `LMF_UOP_LOGN(bind_uop);
  wire    [COUNT_W-1:0] run_limbs = {1'b0, `LMF_UOP_CNT(bind_uop)} + 4'd1;
  wire                  shut = closing[uop_ctx];
  reg     [COUNT_W-1:0] count_of                                          [0:4];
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

  // STATE
  reg [2:0] state_reg;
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
  reg [4:0] pending_reg;
  reg err_reg;
  reg err_out_reg;

  wire [STATE_W-1:0] tag_state = slot_state_flat[bind_tag*STATE_W+:STATE_W];
  wire start = (state_reg == S_IDLE) && bind_valid && init_done && (tag_state == `LMF_MMU_SLOT_FREE);
  wire [4:0] start_has = has;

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
  wire stepping = (state_reg == S_STEP) && (!needs_version || vid_valid);
  wire fire = stepping && step_ready;
  wire last_step = last_limb && (next_phase == 3'd5);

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
  wire transfer = (state_reg == S_READY) && bind_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= S_IDLE;
      tag_reg      <= {TAG_W{1'b0}};
      ctx_reg      <= {CTX_W{1'b0}};
      logn_reg     <= {LOGN_W{1'b0}};
      pidx_reg     <= {PIDX_W{1'b0}};
      imm_pidx_reg <= {PIDX_W{1'b0}};
      is_bconv_reg <= 1'b0;
      is_free_reg  <= 1'b0;
      phase_reg    <= PH_SRC0;
      limb_reg     <= 3'd0;
      pending_reg  <= 5'd0;
      err_reg      <= 1'b0;
      err_out_reg  <= 1'b0;
      for (k = 0; k < 4; k = k + 1) base_reg[k] <= {HANDLE_W{1'b0}};
      for (k = 0; k < 5; k = k + 1) count_reg[k] <= {COUNT_W{1'b0}};
    end else begin
      err_out_reg <= transfer && err_reg;
      pending_reg <= pending_reg + {4'd0, fire} - {4'd0, done_valid};
      if (done_valid && done_err) err_reg <= 1'b1;
      case (state_reg)
        S_IDLE: begin
          if (start) begin
            tag_reg      <= bind_tag;
            ctx_reg      <= uop_ctx;
            logn_reg     <= uop_logn;
            pidx_reg     <= `LMF_UOP_PIDX(bind_uop);
            imm_pidx_reg <= bind_uop[`LMF_UOP_IMM_LSB+:PIDX_W];
            is_bconv_reg <= is_bconv;
            is_free_reg  <= is_free;
            base_reg[0]  <= `LMF_UOP_SRC0(bind_uop);
            base_reg[1]  <= `LMF_UOP_SRC1(bind_uop);
            base_reg[2]  <= `LMF_UOP_SRC2(bind_uop);
            base_reg[3]  <= `LMF_UOP_DST(bind_uop);
            for (k = 0; k < 5; k = k + 1) count_reg[k] <= count_of[k];
            phase_reg <= first_phase(start_has);
            limb_reg  <= 3'd0;
            err_reg   <= 1'b0;
            state_reg <= (start_has == 5'd0) ? S_SETTLE : S_STEP;
          end
        end
        S_STEP: begin
          if (fire) begin
            if (last_step) begin
              state_reg <= S_DRAIN;
            end else if (last_limb) begin
              phase_reg <= next_phase;
              limb_reg  <= 3'd0;
            end else begin
              limb_reg <= limb_reg + 3'd1;
            end
          end
        end
        // Results come back from stage 1. The directory clears of the last steps land one cycle
        // after that, so one more cycle passes before ready.
        S_DRAIN: begin
          if ((pending_reg == 5'd0) || ((pending_reg == 5'd1) && done_valid)) state_reg <= S_SETTLE;
        end
        S_SETTLE: state_reg <= S_READY;
        S_READY:  if (transfer) state_reg <= S_IDLE;
        default:  state_reg <= S_IDLE;
      endcase
    end
  end

  assign bind_ready = (state_reg == S_READY);
  assign bind_err   = err_out_reg;

  // SLOT RECORD
  reg [5*COUNT_W-1:0] counts_packed;
  always @* begin
    for (k = 0; k < 5; k = k + 1) counts_packed[k*COUNT_W+:COUNT_W] = count_of[k];
  end

  assign open_valid  = start;
  assign open_tag    = bind_tag;
  assign open_ctx    = uop_ctx;
  assign open_logn   = uop_logn;
  assign open_free   = is_free;
  assign open_counts = counts_packed;
  assign open_dst    = `LMF_UOP_DST(bind_uop);
  assign open_need   = need;
  assign bound_valid = transfer;
  assign bound_tag   = tag_reg;
  assign bound_err   = err_reg || (done_valid && done_err);

  assign busy        = (state_reg != S_IDLE);
  assign busy_ctx    = ctx_reg;

endmodule
