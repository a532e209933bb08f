// Release and kill sweep: unmaps the written handles of a closing context and reports it empty.
`include "lmf_defs.vh"
`include "lmf_mmu_defs.vh"

module lmf_mmu_sweep (
    input wire clk,
    input wire rst_n,

    input wire init_done,

    // context manager
    input  wire                  jrel_valid,
    output wire                  jrel_ready,
    input  wire [`LMF_CTX_W-1:0] jrel_ctx,
    output wire                  jrel_done,

    // reliability unit
    input  wire                  kill_valid,
    input  wire [`LMF_CTX_W-1:0] kill_ctx,
    output wire                  kill_ack,

    // a bind in progress must finish before its context is swept
    input wire                  bind_busy,
    input wire [`LMF_CTX_W-1:0] bind_busy_ctx,

    // bind steps taken by the control pipeline, read for their destination handles
    input wire bind_step_take,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`LMF_MMU_STEP_W-1:0] bind_step,
    /* verilator lint_on UNUSEDSIGNAL */

    // context holds no version, page, charge or reservation
    input wire [`LMF_CTXS-1:0] clean,

    output wire [ `LMF_CTXS-1:0] closing,
    output wire                  kill_start,
    output wire [`LMF_CTX_W-1:0] kill_start_ctx,
    output wire                  jrel_start,
    output wire [`LMF_CTX_W-1:0] jrel_start_ctx,

    // control pipeline
    output wire                       step_valid,
    input  wire                       step_ready,
    output wire [`LMF_MMU_STEP_W-1:0] step,
    output wire                       step_kill
);

  localparam CTXS = `LMF_CTXS;
  localparam CTX_W = `LMF_CTX_W;
  localparam HANDLE_W = `LMF_HANDLE_W;
  localparam STEP_W = `LMF_MMU_STEP_W;
  localparam HANDLES = `LMF_HANDLES;
  localparam GROUP = 16;  // handles per group of the first-handle search
  localparam GROUPS = HANDLES / GROUP;

  localparam [1:0] E_IDLE = 2'd0;
  localparam [1:0] E_WAIT = 2'd1;  // closing is visible to the bind stepper
  localparam [1:0] E_RUN = 2'd2;

  // KILL
  reg kill_seen_reg;
  reg [CTX_W-1:0] kill_ctx_reg;
  reg kill_pend_reg;  // sweep not yet started
  reg kill_swept_reg;
  reg [CTXS-1:0] kill_closing_reg;
  reg kill_ack_reg;
  wire kill_new = kill_valid && init_done && (!kill_seen_reg || (kill_ctx != kill_ctx_reg));
  wire kill_end = kill_seen_reg && (!kill_valid || (kill_ctx != kill_ctx_reg));

  // JOB RELEASE
  reg jrel_busy_reg;
  reg [CTX_W-1:0] jrel_ctx_reg;
  reg jrel_pend_reg;
  reg jrel_swept_reg;
  reg [CTXS-1:0] jrel_closing_reg;
  reg jrel_done_reg;
  reg jrel_ready_reg;
  wire jrel_take = jrel_valid && jrel_ready_reg;
  wire jrel_finish = jrel_busy_reg && jrel_swept_reg && clean[jrel_ctx_reg] && !jrel_done_reg;

  // WRITTEN HANDLES
  // A handle can only hold a version after a destination bind other than a FREE has written it, so
  // each such step marks its handle and the sweep visits marked handles only. A handle is unmarked
  // when the sweep picks it. A marked handle that a FREE has since emptied costs one step. A context
  // takes no bind step while it is swept, so a mark never meets the unmark of the same handle.
  reg [CTXS*HANDLES-1:0] written_reg;
  wire [`LMF_MMU_KIND_W-1:0] mark_kind = `LMF_MMU_STEP_KIND(bind_step);
  wire mark_free = `LMF_MMU_STEP_FREE(bind_step);
  wire mark_valid = bind_step_take && (mark_kind == `LMF_MMU_B_DST) && !mark_free;
  wire [CTX_W-1:0] mark_ctx = `LMF_MMU_STEP_CTX(bind_step);
  wire [HANDLE_W-1:0] mark_handle = `LMF_MMU_STEP_HANDLE(bind_step);

  // ENGINE
  reg [1:0] engine_reg;
  reg engine_kill_reg;
  reg [CTX_W-1:0] engine_ctx_reg;
  reg [HANDLE_W-1:0] handle_reg;
  reg handle_valid_reg;  // handle_reg holds the next step
  wire engine_pick_kill = kill_pend_reg && !kill_new;
  wire engine_pick_jrel = jrel_pend_reg && !engine_pick_kill;
  wire engine_load = (engine_reg == E_RUN) && (!handle_valid_reg || step_ready);
  wire engine_clear = !(bind_busy && (bind_busy_ctx == engine_ctx_reg));

  // FIRST MARKED HANDLE
  // The context's row is searched in groups of 16, all groups at once.
  reg [HANDLES-1:0] row;
  reg [GROUPS-1:0] group_any;
  reg [GROUPS*4-1:0] group_first;
  reg [3:0] first_group;
  reg [3:0] first_bit;
  reg pick_found;
  integer c;
  integer g;
  integer b;

  always @* begin
    row = {HANDLES{1'b0}};
    for (c = 0; c < CTXS; c = c + 1) begin
      row = row | (written_reg[c*HANDLES+:HANDLES] & {HANDLES{engine_ctx_reg == c[CTX_W-1:0]}});
    end

    group_first = {(GROUPS * 4) {1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_any[g] = |row[g*GROUP+:GROUP];
      for (b = GROUP - 1; b >= 0; b = b - 1) begin
        if (row[g*GROUP+b]) group_first[g*4+:4] = b[3:0];
      end
    end

    first_group = 4'd0;
    for (g = GROUPS - 1; g >= 0; g = g - 1) begin
      if (group_any[g]) first_group = g[3:0];
    end
    first_bit  = group_first[first_group*4+:4];
    pick_found = |group_any;
  end

  wire [HANDLE_W-1:0] pick_handle = {first_group, first_bit};
  wire engine_last = engine_load && !pick_found;
  wire unmark_valid = engine_load && pick_found;

  // MARK UPDATE
  // Context and handle are decoded apart, so that each mark costs a few gates. The mark is applied
  // after the clear, so a handle would be kept for the next sweep if the two ever met.
  reg [CTXS-1:0] mark_ctx_hot;
  reg [CTXS-1:0] unmark_ctx_hot;
  reg [HANDLES-1:0] mark_handle_hot;
  reg [HANDLES-1:0] unmark_handle_hot;
  reg [CTXS*HANDLES-1:0] written_next;
  integer i;
  integer j;

  always @* begin
    for (i = 0; i < CTXS; i = i + 1) begin
      mark_ctx_hot[i]   = mark_valid && (mark_ctx == i[CTX_W-1:0]);
      unmark_ctx_hot[i] = unmark_valid && (engine_ctx_reg == i[CTX_W-1:0]);
    end
    for (j = 0; j < HANDLES; j = j + 1) begin
      mark_handle_hot[j]   = (mark_handle == j[HANDLE_W-1:0]);
      unmark_handle_hot[j] = (pick_handle == j[HANDLE_W-1:0]);
    end
    for (i = 0; i < CTXS; i = i + 1) begin
      written_next[i*HANDLES+:HANDLES] = (written_reg[i*HANDLES+:HANDLES] &
          ~(unmark_handle_hot & {HANDLES{unmark_ctx_hot[i]}})) |
          (mark_handle_hot & {HANDLES{mark_ctx_hot[i]}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      kill_seen_reg    <= 1'b0;
      kill_ctx_reg     <= {CTX_W{1'b0}};
      kill_pend_reg    <= 1'b0;
      kill_swept_reg   <= 1'b0;
      kill_closing_reg <= {CTXS{1'b0}};
      kill_ack_reg     <= 1'b0;
      jrel_busy_reg    <= 1'b0;
      jrel_ctx_reg     <= {CTX_W{1'b0}};
      jrel_pend_reg    <= 1'b0;
      jrel_swept_reg   <= 1'b0;
      jrel_closing_reg <= {CTXS{1'b0}};
      jrel_done_reg    <= 1'b0;
      jrel_ready_reg   <= 1'b0;
      engine_reg       <= E_IDLE;
      engine_kill_reg  <= 1'b0;
      engine_ctx_reg   <= {CTX_W{1'b0}};
      handle_reg       <= {HANDLE_W{1'b0}};
      handle_valid_reg <= 1'b0;
      written_reg      <= {(CTXS * HANDLES) {1'b0}};
    end else begin
      // kill bookkeeping
      if (kill_end) begin
        kill_seen_reg <= 1'b0;
        kill_pend_reg <= 1'b0;
        kill_closing_reg[kill_ctx_reg] <= 1'b0;
      end
      if (kill_new) begin
        kill_seen_reg <= 1'b1;
        kill_ctx_reg <= kill_ctx;
        kill_pend_reg <= 1'b1;
        kill_swept_reg <= 1'b0;
        kill_closing_reg[kill_ctx] <= 1'b1;
      end
      kill_ack_reg <= kill_seen_reg && !kill_end && !kill_pend_reg && kill_swept_reg && clean[kill_ctx_reg];

      // job release bookkeeping
      jrel_done_reg <= jrel_finish;
      jrel_ready_reg <= init_done && !jrel_busy_reg && !jrel_take;
      if (jrel_take) begin
        jrel_busy_reg <= 1'b1;
        jrel_ctx_reg <= jrel_ctx;
        jrel_pend_reg <= 1'b1;
        jrel_swept_reg <= 1'b0;
        jrel_closing_reg[jrel_ctx] <= 1'b1;
      end
      if (jrel_done_reg) begin
        jrel_busy_reg <= 1'b0;
        jrel_closing_reg[jrel_ctx_reg] <= 1'b0;
      end

      // sweep engine
      case (engine_reg)
        E_IDLE: begin
          if (engine_pick_kill || engine_pick_jrel) begin
            engine_reg       <= E_WAIT;
            engine_kill_reg  <= engine_pick_kill;
            engine_ctx_reg   <= engine_pick_kill ? kill_ctx_reg : jrel_ctx_reg;
            handle_valid_reg <= 1'b0;
            if (engine_pick_kill) kill_pend_reg <= 1'b0;
            else jrel_pend_reg <= 1'b0;
          end
        end
        E_WAIT:  if (engine_clear) engine_reg <= E_RUN;
        E_RUN: begin
          if (engine_load) begin
            handle_reg       <= pick_handle;
            handle_valid_reg <= pick_found;
          end
          if (engine_last) begin
            engine_reg <= E_IDLE;
            if (engine_kill_reg && kill_seen_reg && (kill_ctx_reg == engine_ctx_reg) && !kill_new) begin
              kill_swept_reg <= 1'b1;
            end
            if (!engine_kill_reg) jrel_swept_reg <= 1'b1;
          end
        end
        default: engine_reg <= E_IDLE;
      endcase

      written_reg <= written_next;
    end
  end

  reg [STEP_W-1:0] step_word;
  always @* begin
    step_word = {STEP_W{1'b0}};
    `LMF_MMU_STEP_KIND(step_word) = `LMF_MMU_SWEEP;
    `LMF_MMU_STEP_CTX(step_word) = engine_ctx_reg;
    `LMF_MMU_STEP_HANDLE(step_word) = handle_reg;
  end

  assign step_valid     = (engine_reg == E_RUN) && handle_valid_reg;
  assign step           = step_word;
  assign step_kill      = engine_kill_reg;
  assign closing        = kill_closing_reg | jrel_closing_reg;
  assign kill_start     = kill_new;
  assign kill_start_ctx = kill_ctx;
  assign jrel_start     = jrel_take;
  assign jrel_start_ctx = jrel_ctx;
  assign jrel_ready     = jrel_ready_reg;
  assign jrel_done      = jrel_done_reg;
  assign kill_ack       = kill_ack_reg && kill_valid && (kill_ctx == kill_ctx_reg);

endmodule
