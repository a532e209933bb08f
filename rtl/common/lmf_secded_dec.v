// Hsiao (39,32) SECDED decoder, one combinational stage.
module lmf_secded_dec (
    input  wire [38:0] code,
    output wire [31:0] data,
    output wire        single,
    // The port name is fixed by the interface and Verilator only renames it in its C++ model.
    /* verilator lint_off SYMRSVDWORD */
    output wire        double
    /* verilator lint_on SYMRSVDWORD */
);

  localparam DATA_WIDTH = 32;
  localparam CHECK_WIDTH = 7;

  // H COLUMNS
  // Must match the table in lmf_secded_enc.
  localparam [DATA_WIDTH*CHECK_WIDTH-1:0] H_COLUMNS = {
    7'b1101000,
    7'b1011000,
    7'b0111000,
    7'b1100100,
    7'b1010100,
    7'b0110100,
    7'b0101100,
    7'b0011100,
    7'b1100010,
    7'b1010010,
    7'b0110010,
    7'b1001010,
    7'b0101010,
    7'b0011010,
    7'b1000110,
    7'b0100110,
    7'b0010110,
    7'b0001110,
    7'b1100001,
    7'b1010001,
    7'b0110001,
    7'b1001001,
    7'b0101001,
    7'b0011001,
    7'b1000101,
    7'b0100101,
    7'b0010101,
    7'b0001101,
    7'b1000011,
    7'b0010011,
    7'b0001011,
    7'b0000111
  };

  function [DATA_WIDTH-1:0] row_mask;
    input integer check_bit;
    integer column;
    begin
      for (column = 0; column < DATA_WIDTH; column = column + 1) begin
        row_mask[column] = H_COLUMNS[column*CHECK_WIDTH+check_bit];
      end
    end
  endfunction

  wire [CHECK_WIDTH-1:0] syndrome;
  wire [ DATA_WIDTH-1:0] data_flip;
  wire [CHECK_WIDTH-1:0] check_flip;

  // SYNDROME
  genvar row;
  generate
    for (row = 0; row < CHECK_WIDTH; row = row + 1) begin : g_syndrome
      localparam [DATA_WIDTH-1:0] MASK = row_mask(row);
      assign syndrome[row] = ^(code[DATA_WIDTH-1:0] & MASK) ^ code[DATA_WIDTH+row];
    end
  endgenerate

  // COLUMN MATCH
  genvar column;
  generate
    for (column = 0; column < DATA_WIDTH; column = column + 1) begin : g_data_match
      assign data_flip[column] = (syndrome == H_COLUMNS[column*CHECK_WIDTH+:CHECK_WIDTH]);
    end
    for (column = 0; column < CHECK_WIDTH; column = column + 1) begin : g_check_match
      localparam [CHECK_WIDTH-1:0] UNIT = 1 << column;
      assign check_flip[column] = (syndrome == UNIT);
    end
  endgenerate

  // CORRECTION AND STATUS
  // A syndrome that matches no column is uncorrectable whatever its weight. The all-ones syndrome
  // of a poisoned word is one of these, because every data column has weight 3.
  assign data   = code[DATA_WIDTH-1:0] ^ data_flip;
  assign single = (|data_flip) | (|check_flip);
  assign double = (|syndrome) & ~single;

endmodule
