// Broadcast word of MAC_BROADCAST: one fetch per operation slot, ahead of the slot's rows.
`include "lmf_defs.vh"

module lmf_mau_bcast #(
    parameter LANES = 256
) (
    input wire clk,
    input wire rst_n,

    // operation being accepted
    input wire                  new_valid,
    input wire                  new_slot,
    input wire                  new_fetch,  // MAC_BROADCAST that will run
    input wire [          15:0] new_index,  // IMM mod N
    input wire [`LMF_TAG_W-1:0] new_tag,

    // translation, through the unit's arbiter
    output wire                                    xlt_want,
    output wire [                  `LMF_TAG_W-1:0] xlt_tag,
    output wire [            `LMF_BLOCK_IDX_W-1:0] xlt_block,
    input  wire                                    xlt_grant,
    input  wire                                    xlt_answer,
    input  wire [`LMF_BLOCK_PAGES*`LMF_PAGE_W-1:0] xlt_pages,
    input  wire                                    xlt_err,

    // row read, on a port shared with a stream
    output wire                         rd_want,
    input  wire                         rd_go,
    output wire                         rd_valid,
    input  wire                         rd_ready,
    output wire [      `LMF_BANK_W-1:0] rd_bank,
    output wire [      `LMF_PAGE_W-1:0] rd_page,
    input  wire [LANES*`LMF_LANE_W-1:0] rd_data,

    // per slot
    output wire [            1:0] broadcast,    // the slot holds a MAC_BROADCAST
    output wire [            1:0] pending,      // word not yet in, rows must wait
    output wire [            1:0] poison,
    output wire                   word_valid,
    output wire                   word_slot,
    output wire [`LMF_WORD_W-1:0] word,
    output wire [ `LMF_RES_W-1:0] word_res,
    output wire [            1:0] set_residue,
    output wire [            1:0] set_fatal
);

  localparam TAG_W = `LMF_TAG_W;

  reg     [            1:0] broadcast_reg;
  reg     [            1:0] pending_reg;
  reg     [            1:0] started_reg;
  reg     [            1:0] poison_reg;
  reg     [            1:0] settle_reg;  // word written, lane copies load next cycle
  reg     [           15:0] index_reg                                                [0:1];
  reg     [      TAG_W-1:0] tag_reg                                                  [0:1];
  reg                       current_reg;

  wire    [            1:0] waiting;
  wire                      start;
  wire                      start_slot;
  wire                      done;
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [`LMF_LANE_W-1:0] fetched;  // the poison bit comes out on its own
  /* verilator lint_on UNUSEDSIGNAL */
  wire                      fetched_poison;
  wire                      fetched_residue_bad;
  wire                      fetched_xlt_failed;
  wire                      busy;
  integer                   slot;

  // START
  // One fetch runs at a time. Slots are taken in the order of their indices, which is enough
  // because the rows of a slot cannot fire before its word is in.
  assign waiting = pending_reg & ~started_reg;
  assign start = !busy && (|waiting);
  assign start_slot = !waiting[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      broadcast_reg <= 2'b00;
      pending_reg <= 2'b00;
      started_reg <= 2'b00;
      poison_reg <= 2'b00;
      settle_reg <= 2'b00;
      current_reg <= 1'b0;
    end else begin
      settle_reg <= done ? (current_reg ? 2'b10 : 2'b01) : 2'b00;
      for (slot = 0; slot < 2; slot = slot + 1) begin
        if (new_valid && (new_slot == slot[0])) begin
          broadcast_reg[slot] <= new_fetch;
          pending_reg[slot] <= new_fetch;
          started_reg[slot] <= 1'b0;
          poison_reg[slot] <= 1'b0;
        end else if (done && (current_reg == slot[0])) begin
          pending_reg[slot] <= 1'b0;
          poison_reg[slot]  <= fetched_poison;
        end else if (start && (start_slot == slot[0])) begin
          started_reg[slot] <= 1'b1;
        end
      end
      if (start) current_reg <= start_slot;
    end
  end

  always @(posedge clk) begin
    if (new_valid) begin
      index_reg[new_slot] <= new_index;
      tag_reg[new_slot]   <= new_tag;
    end
  end

  // FETCH
  lmf_word_fetch #(
      .LANES(LANES)
  ) u_fetch (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .start_index(index_reg[start_slot]),
      .xlt_valid  (xlt_want),
      .xlt_ready  (xlt_grant),
      .xlt_block  (xlt_block),
      .xlt_answer (xlt_answer),
      .xlt_pages  (xlt_pages),
      .xlt_err    (xlt_err),
      .rd_want    (rd_want),
      .rd_go      (rd_go),
      .rd_valid   (rd_valid),
      .rd_ready   (rd_ready),
      .rd_bank    (rd_bank),
      .rd_page    (rd_page),
      .rd_data    (rd_data),
      .done       (done),
      .word       (fetched),
      .poison     (fetched_poison),
      .residue_bad(fetched_residue_bad),
      .xlt_failed (fetched_xlt_failed),
      .busy       (busy)
  );

  // OUTPUTS
  assign xlt_tag = tag_reg[current_reg];
  assign broadcast = broadcast_reg;
  assign pending = pending_reg | settle_reg;
  assign poison = poison_reg;
  assign word_valid = done && !fetched_xlt_failed;
  assign word_slot = current_reg;
  assign word = fetched[`LMF_WORD_W-1:0];
  assign word_res = fetched[`LMF_WORD_W+:`LMF_RES_W];
  assign set_residue = (done && fetched_residue_bad) ? (current_reg ? 2'b10 : 2'b01) : 2'b00;
  assign set_fatal = (done && fetched_xlt_failed) ? (current_reg ? 2'b10 : 2'b01) : 2'b00;

endmodule
