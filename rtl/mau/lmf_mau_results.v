// Result queue in front of a write stream, with the gate that lets the stream raise a write.
`include "lmf_defs.vh"

module lmf_mau_results #(
    parameter WORDS   = 16,
    parameter WORD_W  = `LMF_LANE_W,
    parameter DEPTH   = 16,
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input wire clk,
    input wire rst_n,

    input wire                    push_valid,
    input wire                    push_slot,
    input wire [WORDS*WORD_W-1:0] push_data,

    input wire [1:0] slot_valid,
    input wire       slot_older,
    input wire [1:0] slot_halt,

    input  wire                    writer_slot,
    input  wire                    writer_holds,    // a write request is up
    input  wire                    writer_granted,
    output wire                    data_ok,
    output wire [WORDS*WORD_W-1:0] head_data,
    output wire                    take,
    output wire [   2*COUNT_W-1:0] slot_count
);

  localparam [COUNT_W-1:0] ONE = 1;
  localparam [COUNT_W-1:0] ZERO = 0;

  wire               head_valid;
  wire               head_slot;
  wire               drop;
  wire               other_older;
  wire [COUNT_W-1:0] writer_rows;
  wire [COUNT_W-1:0] other_rows;
  wire [COUNT_W-1:0] writer_rows_next;
  wire [COUNT_W-1:0] other_rows_next;
  /* verilator lint_off UNUSEDSIGNAL */
  wire               store_ready;  // the unit's reservation keeps the queue from filling
  wire [COUNT_W-1:0] count;
  /* verilator lint_on UNUSEDSIGNAL */

  lmf_mau_rowq #(
      .WORDS (WORDS),
      .WORD_W(WORD_W),
      .TAG_W (1),
      .DEPTH (DEPTH),
      .BYPASS(0)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_valid (push_valid),
      .push_tag   (push_slot),
      .push_data  (push_data),
      .head_valid (head_valid),
      .head_tag   (head_slot),
      .head_data  (head_data),
      .take       (take),
      .store_ready(store_ready),
      .count      (count),
      .slot_count (slot_count)
  );

  // DROP
  // Rows of a stopped operation leave from the head unwritten, except a row whose write request
  // is already up, because a raised request cannot be withdrawn.
  assign drop = head_valid && slot_halt[head_slot] && !writer_holds;
  assign take = writer_granted || drop;

  // WRITE GATE
  // The write is raised for the next cycle, when the head will hold the row to write. The queue
  // must then hold a row of the writer's slot and nothing of an older slot ahead of it.
  assign other_older = slot_valid[!writer_slot] && (slot_older == !writer_slot);
  assign writer_rows = slot_count[writer_slot*COUNT_W+:COUNT_W];
  assign other_rows = slot_count[!writer_slot*COUNT_W+:COUNT_W];
  assign writer_rows_next = writer_rows + ((push_valid && (push_slot == writer_slot)) ? ONE : ZERO)
      - ((take && (head_slot == writer_slot)) ? ONE : ZERO);
  assign other_rows_next = other_rows + ((push_valid && (push_slot != writer_slot)) ? ONE : ZERO)
      - ((take && (head_slot != writer_slot)) ? ONE : ZERO);
  assign data_ok = (writer_rows_next != ZERO) && (!other_older || (other_rows_next == ZERO));

endmodule
