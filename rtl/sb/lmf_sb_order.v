// Program-order and dependence matrices of the window.
`include "lmf_defs.vh"

module lmf_sb_order (
    input wire clk,
    input wire rst_n,

    // entry being dispatched
    input wire                     alloc,
    input wire [  `LMF_WINDOW-1:0] alloc_slot,   // one-hot
    input wire [   `LMF_CTX_W-1:0] new_ctx,
    input wire                     new_barrier,
    input wire                     new_writes,
    input wire                     new_read0,
    input wire                     new_read1,
    input wire                     new_read2,
    input wire [`LMF_HANDLE_W-1:0] new_src0_lo,
    input wire [  `LMF_HANDLE_W:0] new_src0_hi,
    input wire [`LMF_HANDLE_W-1:0] new_src1_lo,
    input wire [  `LMF_HANDLE_W:0] new_src1_hi,
    input wire [`LMF_HANDLE_W-1:0] new_src2_lo,
    input wire [  `LMF_HANDLE_W:0] new_src2_hi,
    input wire [`LMF_HANDLE_W-1:0] new_dst_lo,
    input wire [  `LMF_HANDLE_W:0] new_dst_hi,

    // entries in the window
    input wire [                  `LMF_WINDOW-1:0] slot_valid,
    input wire [       `LMF_WINDOW*`LMF_CTX_W-1:0] slot_ctx,
    input wire [                  `LMF_WINDOW-1:0] slot_writes,
    input wire [                  `LMF_WINDOW-1:0] slot_barrier,
    input wire [    `LMF_WINDOW*`LMF_HANDLE_W-1:0] slot_dst_lo,
    input wire [`LMF_WINDOW*(`LMF_HANDLE_W+1)-1:0] slot_dst_hi,
    input wire [                  `LMF_WINDOW-1:0] leave,         // entries leaving this cycle

    output wire [`LMF_WINDOW*`LMF_WINDOW-1:0] older,  // row i: older entries of the same context
    output wire [`LMF_WINDOW-1:0] dep_clear,
    output wire [`LMF_WINDOW-1:0] oldest
);

  localparam SLOTS = `LMF_WINDOW;
  localparam CTX_W = `LMF_CTX_W;
  localparam HANDLE_W = `LMF_HANDLE_W;

  function overlap;
    input [HANDLE_W-1:0] a_lo;
    input [HANDLE_W:0] a_hi;
    input [HANDLE_W-1:0] b_lo;
    input [HANDLE_W:0] b_hi;
    begin
      overlap = ({1'b0, a_lo} <= b_hi) && ({1'b0, b_lo} <= a_hi);
    end
  endfunction

  // NEW ROW
  wire [SLOTS-1:0] same;
  wire [SLOTS-1:0] hazard;

  genvar j;
  generate
    for (j = 0; j < SLOTS; j = j + 1) begin : g_column
      wire [HANDLE_W-1:0] lo;
      wire [  HANDLE_W:0] hi;
      wire                raw;
      wire                waw;

      assign lo = slot_dst_lo[j*HANDLE_W+:HANDLE_W];
      assign hi = slot_dst_hi[j*(HANDLE_W+1)+:HANDLE_W+1];
      assign raw = slot_writes[j] && ((new_read0 && overlap(
          new_src0_lo, new_src0_hi, lo, hi
      )) || (new_read1 && overlap(
          new_src1_lo, new_src1_hi, lo, hi
      )) || (new_read2 && overlap(
          new_src2_lo, new_src2_hi, lo, hi
      )));
      assign waw = slot_writes[j] && new_writes && overlap(new_dst_lo, new_dst_hi, lo, hi);

      // An entry retiring in this cycle is already gone for the new one.
      assign same[j] = slot_valid[j] && !leave[j] && (slot_ctx[j*CTX_W+:CTX_W] == new_ctx);
      assign hazard[j] = same[j] && (raw || waw || slot_barrier[j] || new_barrier);
    end
  endgenerate

  // MATRICES
  reg     [SLOTS*SLOTS-1:0] older_reg;
  reg     [SLOTS*SLOTS-1:0] older_next;
  reg     [SLOTS*SLOTS-1:0] dep_reg;
  reg     [SLOTS*SLOTS-1:0] dep_next;
  reg     [      SLOTS-1:0] dep_clear_reg;
  reg     [      SLOTS-1:0] oldest_reg;

  integer                   row;
  always @* begin
    for (row = 0; row < SLOTS; row = row + 1) begin
      if (alloc && alloc_slot[row]) begin
        older_next[row*SLOTS+:SLOTS] = same;
        dep_next[row*SLOTS+:SLOTS]   = hazard;
      end else if (leave[row]) begin
        older_next[row*SLOTS+:SLOTS] = {SLOTS{1'b0}};
        dep_next[row*SLOTS+:SLOTS]   = {SLOTS{1'b0}};
      end else begin
        older_next[row*SLOTS+:SLOTS] = older_reg[row*SLOTS+:SLOTS] & ~leave;
        dep_next[row*SLOTS+:SLOTS]   = dep_reg[row*SLOTS+:SLOTS] & ~leave;
      end
    end
  end

  integer entry;
  always @(posedge clk) begin
    if (!rst_n) begin
      older_reg     <= {(SLOTS * SLOTS) {1'b0}};
      dep_reg       <= {(SLOTS * SLOTS) {1'b0}};
      dep_clear_reg <= {SLOTS{1'b1}};
      oldest_reg    <= {SLOTS{1'b1}};
    end else begin
      older_reg <= older_next;
      dep_reg   <= dep_next;
      for (entry = 0; entry < SLOTS; entry = entry + 1) begin
        dep_clear_reg[entry] <= ~|dep_next[entry*SLOTS+:SLOTS];
        oldest_reg[entry]    <= ~|older_next[entry*SLOTS+:SLOTS];
      end
    end
  end

  assign older = older_reg;
  assign dep_clear = dep_clear_reg;
  assign oldest = oldest_reg;

endmodule
