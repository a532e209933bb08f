// Hsiao (39,32) SECDED encoder, data in code[31:0] and check bits in code[38:32].
module lmf_secded_enc (
    input  wire [31:0] data,
    output wire [38:0] code
);

  localparam DATA_WIDTH = 32;
  localparam CHECK_WIDTH = 7;

  // H COLUMNS
  // Column j, for data bit j, is entry j counted from the right. lmf_secded_dec holds the same table.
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

  // CHECK BITS
  genvar row;
  generate
    for (row = 0; row < CHECK_WIDTH; row = row + 1) begin : g_check
      localparam [DATA_WIDTH-1:0] MASK = row_mask(row);
      assign code[DATA_WIDTH+row] = ^(data & MASK);
    end
  endgenerate

  assign code[DATA_WIDTH-1:0] = data;

endmodule
