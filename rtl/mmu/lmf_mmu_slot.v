// Per window slot record of what the entry bound and what it was charged.
`include "lmf_defs.vh"
`include "lmf_mmu_defs.vh"

module lmf_mmu_slot (
    input wire clk,
    input wire rst_n,

    // a bind starts
    input wire                          open_valid,
    input wire [        `LMF_TAG_W-1:0] open_tag,
    input wire [        `LMF_CTX_W-1:0] open_ctx,
    input wire [       `LMF_LOGN_W-1:0] open_logn,
    input wire                          open_free,
    input wire [5*`LMF_MMU_COUNT_W-1:0] open_counts,
    input wire [     `LMF_HANDLE_W-1:0] open_dst,
    input wire [   `LMF_MMU_NEED_W-1:0] open_need,

    // the bind handshake ends
    input wire                  bound_valid,
    input wire [`LMF_TAG_W-1:0] bound_tag,
    input wire                  bound_err,

    // retire queued or undo taken
    input wire                  claim_ret_valid,
    input wire [`LMF_TAG_W-1:0] claim_ret_tag,
    input wire                  claim_undo_valid,
    input wire [`LMF_TAG_W-1:0] claim_undo_tag,

    // every retire step issued, or a retire with none
    input wire                  close_valid,
    input wire [`LMF_TAG_W-1:0] close_tag,
    input wire                  close_bare_valid,
    input wire [`LMF_TAG_W-1:0] close_bare_tag,

    // reservation and allocation
    input wire                  charge_valid,
    input wire [`LMF_TAG_W-1:0] charge_tag,
    input wire                  grow_valid,
    input wire [`LMF_TAG_W-1:0] grow_tag,
    input wire [           3:0] grow_count,

    output wire [`LMF_WINDOW*`LMF_MMU_SLOT_STATE_W-1:0] state_flat,
    output wire [           `LMF_WINDOW*`LMF_CTX_W-1:0] ctx_flat,
    output wire [          `LMF_WINDOW*`LMF_LOGN_W-1:0] logn_flat,
    output wire [                      `LMF_WINDOW-1:0] free_flat,
    output wire [   `LMF_WINDOW*5*`LMF_MMU_COUNT_W-1:0] counts_flat,
    output wire [        `LMF_WINDOW*`LMF_HANDLE_W-1:0] dst_flat,
    output wire [      `LMF_WINDOW*`LMF_MMU_NEED_W-1:0] need_flat,
    output wire [      `LMF_WINDOW*`LMF_MMU_NEED_W-1:0] charge_flat,
    output wire [      `LMF_WINDOW*`LMF_MMU_NEED_W-1:0] alloc_flat
);

  localparam SLOTS = `LMF_WINDOW;
  localparam STATE_W = `LMF_MMU_SLOT_STATE_W;
  localparam CTX_W = `LMF_CTX_W;
  localparam LOGN_W = `LMF_LOGN_W;
  localparam COUNTS_W = 5 * `LMF_MMU_COUNT_W;
  localparam HANDLE_W = `LMF_HANDLE_W;
  localparam NEED_W = `LMF_MMU_NEED_W;

  reg [ STATE_W-1:0] state_reg [0:SLOTS-1];
  reg [   CTX_W-1:0] ctx_reg   [0:SLOTS-1];
  reg [  LOGN_W-1:0] logn_reg  [0:SLOTS-1];
  reg [   SLOTS-1:0] free_reg;
  reg [COUNTS_W-1:0] counts_reg[0:SLOTS-1];
  reg [HANDLE_W-1:0] dst_reg   [0:SLOTS-1];
  reg [  NEED_W-1:0] need_reg  [0:SLOTS-1];
  reg [  NEED_W-1:0] charge_reg[0:SLOTS-1];
  reg [  NEED_W-1:0] alloc_reg [0:SLOTS-1];

  integer s;

  always @(posedge clk) begin
    if (!rst_n) begin
      free_reg <= {SLOTS{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        state_reg[s]  <= `LMF_MMU_SLOT_FREE;
        ctx_reg[s]    <= {CTX_W{1'b0}};
        logn_reg[s]   <= {LOGN_W{1'b0}};
        counts_reg[s] <= {COUNTS_W{1'b0}};
        dst_reg[s]    <= {HANDLE_W{1'b0}};
        need_reg[s]   <= {NEED_W{1'b0}};
        charge_reg[s] <= {NEED_W{1'b0}};
        alloc_reg[s]  <= {NEED_W{1'b0}};
      end
    end else begin
      // STATE
      if (close_valid) state_reg[close_tag] <= `LMF_MMU_SLOT_FREE;
      if (close_bare_valid) state_reg[close_bare_tag] <= `LMF_MMU_SLOT_FREE;
      if (claim_undo_valid) state_reg[claim_undo_tag] <= `LMF_MMU_SLOT_RETIRING;
      if (claim_ret_valid) state_reg[claim_ret_tag] <= `LMF_MMU_SLOT_RETIRING;
      if (bound_valid) state_reg[bound_tag] <= bound_err ? `LMF_MMU_SLOT_UNDO : `LMF_MMU_SLOT_BOUND;
      if (open_valid) state_reg[open_tag] <= `LMF_MMU_SLOT_BINDING;

      // RECORD
      if (open_valid) begin
        ctx_reg[open_tag]    <= open_ctx;
        logn_reg[open_tag]   <= open_logn;
        free_reg[open_tag]   <= open_free;
        counts_reg[open_tag] <= open_counts;
        dst_reg[open_tag]    <= open_dst;
        need_reg[open_tag]   <= open_need;
      end

      // CHARGE AND ALLOCATION
      if (charge_valid) charge_reg[charge_tag] <= need_reg[charge_tag];
      if (grow_valid)
        alloc_reg[grow_tag] <= alloc_reg[grow_tag] + {{(NEED_W - 4) {1'b0}}, grow_count};
      if (open_valid) begin
        charge_reg[open_tag] <= {NEED_W{1'b0}};
        alloc_reg[open_tag]  <= {NEED_W{1'b0}};
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_flat
      assign state_flat[g*STATE_W+:STATE_W]    = state_reg[g];
      assign ctx_flat[g*CTX_W+:CTX_W]          = ctx_reg[g];
      assign logn_flat[g*LOGN_W+:LOGN_W]       = logn_reg[g];
      assign counts_flat[g*COUNTS_W+:COUNTS_W] = counts_reg[g];
      assign dst_flat[g*HANDLE_W+:HANDLE_W]    = dst_reg[g];
      assign need_flat[g*NEED_W+:NEED_W]       = need_reg[g];
      assign charge_flat[g*NEED_W+:NEED_W]     = charge_reg[g];
      assign alloc_flat[g*NEED_W+:NEED_W]      = alloc_reg[g];
    end
  endgenerate

  assign free_flat = free_reg;

endmodule
