// Retire stepper: drops the bindings of a retired entry, or of a failed bind, one limb per step.
`include "lmf_defs.vh"
`include "lmf_mmu_defs.vh"

module lmf_mmu_ret (
    input wire clk,
    input wire rst_n,

    // scoreboard
    input wire                  ret_valid,
    input wire [`LMF_TAG_W-1:0] ret_tag,
    input wire                  ret_commit,

    // slot record
    input wire [`LMF_WINDOW*`LMF_MMU_SLOT_STATE_W-1:0] slot_state_flat,
    input wire [           `LMF_WINDOW*`LMF_CTX_W-1:0] slot_ctx_flat,
    input wire [                      `LMF_WINDOW-1:0] slot_free_flat,
    input wire [   `LMF_WINDOW*5*`LMF_MMU_COUNT_W-1:0] slot_counts_flat,
    input wire [        `LMF_WINDOW*`LMF_HANDLE_W-1:0] slot_dst_flat,
    input wire [      `LMF_WINDOW*`LMF_MMU_NEED_W-1:0] slot_charge_flat,
    input wire [      `LMF_WINDOW*`LMF_MMU_NEED_W-1:0] slot_alloc_flat,
    input wire [                        `LMF_CTXS-1:0] closing,

    output wire                  claim_ret_valid,
    output wire [`LMF_TAG_W-1:0] claim_ret_tag,
    output wire                  claim_undo_valid,
    output wire [`LMF_TAG_W-1:0] claim_undo_tag,
    output wire                  close_valid,
    output wire [`LMF_TAG_W-1:0] close_tag,
    output wire                  close_bare_valid,
    output wire [`LMF_TAG_W-1:0] close_bare_tag,

    // unused charge goes back to the context
    output wire                       refund_valid,
    output wire [     `LMF_CTX_W-1:0] refund_ctx,
    output wire [`LMF_MMU_NEED_W-1:0] refund_pages,

    // control pipeline
    output wire                       step_valid,
    input  wire                       step_ready,
    output wire [`LMF_MMU_STEP_W-1:0] step
);

  localparam SLOTS = `LMF_WINDOW;
  localparam TAG_W = `LMF_TAG_W;
  localparam CTX_W = `LMF_CTX_W;
  localparam HANDLE_W = `LMF_HANDLE_W;
  localparam COUNT_W = `LMF_MMU_COUNT_W;
  localparam NEED_W = `LMF_MMU_NEED_W;
  localparam STEP_W = `LMF_MMU_STEP_W;
  localparam STATE_W = `LMF_MMU_SLOT_STATE_W;
  localparam COUNTS_W = 5 * COUNT_W;
  localparam [2:0] PH_DST = 3'd3;
  localparam [2:0] PH_SCR = 3'd4;
  localparam [2:0] PH_NONE = 3'd5;

  integer                k;

  // QUEUE
  // Retires are taken in arrival order, because two commits of one handle must land in order. A
  // retire with no limb (NOP, FENCE, JOB_END, or any entry bound while its context was closing)
  // touches no handle and holds no charge, so its record is closed at once instead, and the stepper
  // spends no cycle on it.
  wire    [ STATE_W-1:0] ret_state = slot_state_flat[ret_tag*STATE_W+:STATE_W];
  wire    [COUNTS_W-1:0] ret_counts = slot_counts_flat[ret_tag*COUNTS_W+:COUNTS_W];
  wire                   ret_bound = ret_valid && (ret_state == `LMF_MMU_SLOT_BOUND);
  wire                   accept = ret_bound && (ret_counts != {COUNTS_W{1'b0}});
  wire                   queue_valid;
  wire    [     TAG_W:0] queue_data;
  wire                   queue_pop;
  wire                   unused_queue_ready;
  wire    [         5:0] unused_queue_count;

  lmf_fifo #(
      .WIDTH(TAG_W + 1),
      .DEPTH(SLOTS)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(accept),
      .s_ready(unused_queue_ready),
      .s_data ({ret_commit, ret_tag}),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_data),
      .count  (unused_queue_count)
  );

  assign claim_ret_valid  = accept;
  assign claim_ret_tag    = ret_tag;
  assign close_bare_valid = ret_bound && !accept;
  assign close_bare_tag   = ret_tag;

  // UNDO PICK
  reg [SLOTS-1:0] undo;
  reg [TAG_W-1:0] undo_tag;
  always @* begin
    undo_tag = {TAG_W{1'b0}};
    for (k = SLOTS - 1; k >= 0; k = k - 1) begin
      undo[k] = (slot_state_flat[k*STATE_W+:STATE_W] == `LMF_MMU_SLOT_UNDO);
      if (undo[k]) undo_tag = k[TAG_W-1:0];
    end
  end

  // STEPPER
  reg                 active_reg;
  reg  [   TAG_W-1:0] tag_reg;
  reg  [   CTX_W-1:0] ctx_reg;
  reg                 commit_reg;
  reg                 free_reg;
  reg  [HANDLE_W-1:0] dst_reg;
  reg  [ COUNT_W-1:0] count_reg                                                   [0:4];
  reg  [         2:0] phase_reg;
  reg  [         2:0] limb_reg;

  wire                finish;
  // The next retire loads in the cycle the last one finishes, so retires with nothing to drop
  // go at one per cycle.
  wire                load = (!active_reg || finish) && ((|undo) || queue_valid);
  wire                load_undo = |undo;
  wire [   TAG_W-1:0] load_tag = load_undo ? undo_tag : queue_data[TAG_W-1:0];
  wire                load_commit = !load_undo && queue_data[TAG_W];
  wire [COUNTS_W-1:0] load_counts = slot_counts_flat[load_tag*COUNTS_W+:COUNTS_W];
  wire                load_free = slot_free_flat[load_tag];
  reg  [         4:0] load_has;

  assign queue_pop        = load && !load_undo;
  assign claim_undo_valid = load && load_undo;
  assign claim_undo_tag   = undo_tag;

  // A FREE that is discarded leaves its handle alone, so its destination phase is skipped.
  always @* begin
    for (k = 0; k < 5; k = k + 1) begin
      load_has[k] = (load_counts[k*COUNT_W+:COUNT_W] != 4'd0);
    end
    if (load_free && !load_commit) load_has[PH_DST] = 1'b0;
  end

  function [2:0] first_phase;
    input [4:0] mask;
    integer p;
    begin
      first_phase = PH_NONE;
      for (p = 4; p >= 0; p = p - 1) begin
        if (mask[p]) first_phase = p[2:0];
      end
    end
  endfunction

  reg [4:0] later_mask;
  always @* begin
    for (k = 0; k < 5; k = k + 1) begin
      later_mask[k] = (k > phase_reg) && (count_reg[k] != 4'd0) && !((k[2:0] == PH_DST) && free_reg && !commit_reg);
    end
  end

  wire [2:0] next_phase = first_phase(later_mask);
  wire last_limb = ({1'b0, limb_reg} + 4'd1) == count_reg[phase_reg];
  wire stepping = active_reg && (phase_reg != PH_NONE);
  wire fire = stepping && step_ready;
  assign finish = active_reg && ((phase_reg == PH_NONE) || (fire && last_limb && (next_phase == PH_NONE)));

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      tag_reg    <= {TAG_W{1'b0}};
      ctx_reg    <= {CTX_W{1'b0}};
      commit_reg <= 1'b0;
      free_reg   <= 1'b0;
      dst_reg    <= {HANDLE_W{1'b0}};
      phase_reg  <= PH_NONE;
      limb_reg   <= 3'd0;
      for (k = 0; k < 5; k = k + 1) count_reg[k] <= {COUNT_W{1'b0}};
    end else begin
      if (load) begin
        active_reg <= 1'b1;
        tag_reg    <= load_tag;
        ctx_reg    <= slot_ctx_flat[load_tag*CTX_W+:CTX_W];
        commit_reg <= load_commit;
        free_reg   <= load_free;
        dst_reg    <= slot_dst_flat[load_tag*HANDLE_W+:HANDLE_W];
        for (k = 0; k < 5; k = k + 1) count_reg[k] <= load_counts[k*COUNT_W+:COUNT_W];
        phase_reg <= first_phase(load_has);
        limb_reg  <= 3'd0;
      end else if (finish) begin
        active_reg <= 1'b0;
      end else if (fire) begin
        if (last_limb) begin
          phase_reg <= next_phase;
          limb_reg  <= 3'd0;
        end else begin
          limb_reg <= limb_reg + 3'd1;
        end
      end
    end
  end

  // Commits of a closing context are discarded, so a swept handle is never mapped again.
  reg [STEP_W-1:0] step_word;
  always @* begin
    step_word = {STEP_W{1'b0}};
    `LMF_MMU_STEP_CTX(step_word) = ctx_reg;
    `LMF_MMU_STEP_SLOT(step_word) = tag_reg;
    `LMF_MMU_STEP_OPND(step_word) = phase_reg;
    `LMF_MMU_STEP_LIMB(step_word) = limb_reg;
    `LMF_MMU_STEP_HANDLE(step_word) = dst_reg + {5'd0, limb_reg};
    `LMF_MMU_STEP_COMMIT(step_word) = commit_reg && !closing[ctx_reg];
    `LMF_MMU_STEP_FREE(step_word) = free_reg;
    if (phase_reg == PH_SCR) `LMF_MMU_STEP_KIND(step_word) = `LMF_MMU_R_SCR;
    else if (phase_reg == PH_DST) `LMF_MMU_STEP_KIND(step_word) = `LMF_MMU_R_DST;
    else `LMF_MMU_STEP_KIND(step_word) = `LMF_MMU_R_SRC;
  end

  assign step_valid = stepping;
  assign step       = step_word;

  // REFUND
  wire [NEED_W-1:0] charge = slot_charge_flat[tag_reg*NEED_W+:NEED_W];
  wire [NEED_W-1:0] allocated = slot_alloc_flat[tag_reg*NEED_W+:NEED_W];

  assign close_valid  = finish;
  assign close_tag    = tag_reg;
  assign refund_valid = finish;
  assign refund_ctx   = ctx_reg;
  assign refund_pages = charge - allocated;

endmodule
