// Row queue built from one FIFO slice per word, tagged per row with its operation slot.
`include "lmf_defs.vh"

module lmf_mau_rowq #(
    parameter WORDS   = 16,
    parameter WORD_W  = `LMF_LANE_W,
    parameter TAG_W   = 1,                 // bit 0 is the operation slot
    parameter DEPTH   = 8,
    parameter BYPASS  = 0,                 // an empty queue hands the pushed row straight out
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input wire clk,
    input wire rst_n,

    input wire                    push_valid,
    input wire [       TAG_W-1:0] push_tag,
    input wire [WORDS*WORD_W-1:0] push_data,

    output wire                    head_valid,
    output wire [       TAG_W-1:0] head_tag,
    output wire [WORDS*WORD_W-1:0] head_data,
    input  wire                    take,

    output wire                 store_ready,
    output wire [  COUNT_W-1:0] count,
    output wire [2*COUNT_W-1:0] slot_count
);

  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  wire                       fifo_valid;
  wire    [       TAG_W-1:0] fifo_tag;
  wire    [WORDS*WORD_W-1:0] fifo_data;
  wire                       pass;
  wire                       store;
  wire                       pop;
  reg     [     COUNT_W-1:0] slot_count_reg[0:1];
  integer                    slot;

  // FALL-THROUGH
  assign pass = (BYPASS != 0) && !fifo_valid && push_valid && take;
  assign store = push_valid && !pass;
  assign pop = fifo_valid && take;

  assign head_valid = fifo_valid || ((BYPASS != 0) && push_valid);
  assign head_tag = fifo_valid ? fifo_tag : push_tag;
  assign head_data = fifo_valid ? fifo_data : push_data;

  // TAG SLICE
  lmf_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(DEPTH)
  ) u_tag (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(store),
      .s_ready(store_ready),
      .s_data (push_tag),
      .m_valid(fifo_valid),
      .m_ready(pop),
      .m_data (fifo_tag),
      .count  (count)
  );

  // WORD SLICES
  // Every slice sees the same pushes and pops as the tag slice, so only the tag slice's status is
  // used. Each slice stays below the flop limit of lmf_fifo and is never mapped to a macro.
  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      /* verilator lint_off UNUSEDSIGNAL */
      wire               slice_ready;
      wire               slice_valid;
      wire [COUNT_W-1:0] slice_count;
      /* verilator lint_on UNUSEDSIGNAL */

      lmf_fifo #(
          .WIDTH(WORD_W),
          .DEPTH(DEPTH)
      ) u_slice (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(store),
          .s_ready(slice_ready),
          .s_data (push_data[word*WORD_W+:WORD_W]),
          .m_valid(slice_valid),
          .m_ready(pop),
          .m_data (fifo_data[word*WORD_W+:WORD_W]),
          .count  (slice_count)
      );
    end
  endgenerate

  // ROWS PER SLOT
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_count_reg[0] <= {COUNT_W{1'b0}};
      slot_count_reg[1] <= {COUNT_W{1'b0}};
    end else begin
      for (slot = 0; slot < 2; slot = slot + 1) begin
        case ({
          store && (push_tag[0] == slot[0]), pop && (fifo_tag[0] == slot[0])
        })
          2'b10:   slot_count_reg[slot] <= slot_count_reg[slot] + COUNT_ONE;
          2'b01:   slot_count_reg[slot] <= slot_count_reg[slot] - COUNT_ONE;
          default: ;
        endcase
      end
    end
  end

  assign slot_count = {slot_count_reg[1], slot_count_reg[0]};

endmodule
