// Gather rows: holds read rows of open groups and cuts them into butterfly chunks.
`include "lmf_defs.vh"
`include "lmf_ntt_defs.vh"

module lmf_ntt_gather #(
    parameter LANES = 256
) (
    input wire clk,

    // row writes from the scratchpad read port
    input wire                         row_write,
    input wire [                  3:0] row_index,
    input wire [LANES*`LMF_LANE_W-1:0] row_data,

    // extraction, registered output one cycle later
    input  wire                         ext_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The chunk control bus is shared by every stage, and each stage reads its own fields.
    input  wire [    `LMF_NTT_CC_W-1:0] ext_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [LANES*`LMF_LANE_W-1:0] chunk_words,
    output wire                         free_valid,
    output wire [                  3:0] free_base,
    output wire                         free_radix4
);

  localparam ROWS = `LMF_NTT_GATHER_ROWS;
  localparam LANE_W = `LMF_LANE_W;
  localparam ROW_BITS = LANES * LANE_W;
  localparam HALF = LANES / 2;
  localparam EIGHTH = LANES / 8;

  wire [ROWS*ROW_BITS-1:0] stored;
  wire [   4*ROW_BITS-1:0] picked;
  wire [     ROW_BITS-1:0] words;
  reg  [     ROW_BITS-1:0] chunk_reg;

  wire                     radix4;
  wire                     inverse;
  wire [              3:0] base;
  wire [              2:0] chunk;
  genvar row;
  genvar pick;
  genvar word;

  // ROW STORAGE
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      reg [ROW_BITS-1:0] data_reg;

      always @(posedge clk) begin
        if (row_write && row_index == row) data_reg <= row_data;
      end

      assign stored[row*ROW_BITS+:ROW_BITS] = data_reg;
    end
  endgenerate

  assign radix4 = ext_data[`LMF_NTT_GD_R4];
  assign inverse = ext_data[`LMF_NTT_GD_INV];
  assign base = ext_data[`LMF_NTT_GD_GBASE+:4];
  assign chunk = ext_data[`LMF_NTT_CC_T+:3];

  // GROUP ROWS
  generate
    for (pick = 0; pick < 4; pick = pick + 1) begin : g_pick
      wire [4:0] index = {1'b0, base} + pick;
      // bases are even and groups never run past the last row
      assign picked[pick*ROW_BITS+:ROW_BITS] = stored[index*ROW_BITS+:ROW_BITS];
    end
  endgenerate

  // CHUNK WIRING
  // Word 4b+k (radix-4) or 2b+k (radix-2) is input k of butterfly b of the chunk.
  generate
    for (word = 0; word < LANES; word = word + 1) begin : g_word
      wire [LANE_W-1:0] forward4;
      wire [LANE_W-1:0] inverse4;
      wire [LANE_W-1:0] forward2;
      wire [LANE_W-1:0] inverse2;

      if (word < HALF) begin : g_half
        assign forward4 = picked[(word%4)*ROW_BITS+({29'd0, chunk}*EIGHTH+word/4)*LANE_W+:LANE_W];
        assign inverse4 = picked[chunk[2:1]*ROW_BITS+({31'd0, chunk[0]}*HALF+word)*LANE_W+:LANE_W];
      end else begin : g_upper
        assign forward4 = {LANE_W{1'b0}};
        assign inverse4 = {LANE_W{1'b0}};
      end
      assign forward2 = picked[(word%2)*ROW_BITS+({31'd0, chunk[0]}*HALF+word/2)*LANE_W+:LANE_W];
      assign inverse2 = picked[chunk[0]*ROW_BITS+word*LANE_W+:LANE_W];

      assign words[word*LANE_W+:LANE_W] = radix4 ? (inverse ? inverse4 : forward4)
                                                 : (inverse ? inverse2 : forward2);
    end
  endgenerate

  always @(posedge clk) begin
    if (ext_valid) chunk_reg <= words;
  end

  assign chunk_words = chunk_reg;

  // The group's rows are free once its last chunk has been cut.
  assign free_valid  = ext_valid && ext_data[`LMF_NTT_CC_LAST];
  assign free_base   = base;
  assign free_radix4 = radix4;

endmodule
