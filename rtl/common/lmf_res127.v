// Residue of a word modulo 127, folded in 7-bit chunks with end-around carry.
module lmf_res127 #(
    parameter WIDTH = 32
) (
    input  wire [WIDTH-1:0] value,
    output wire [      6:0] residue
);

  localparam CHUNK_WIDTH = 7;
  localparam CHUNKS = (WIDTH + CHUNK_WIDTH - 1) / CHUNK_WIDTH;
  localparam PADDED_WIDTH = CHUNKS * CHUNK_WIDTH;
  localparam SUM_WIDTH = CHUNK_WIDTH + $clog2(CHUNKS) + 1;
  localparam HIGH_WIDTH = SUM_WIDTH - CHUNK_WIDTH;
  localparam [CHUNK_WIDTH-1:0] MODULUS = {CHUNK_WIDTH{1'b1}};

  reg  [PADDED_WIDTH-1:0] padded;
  reg  [   SUM_WIDTH-1:0] chunk_sum;
  wire [ CHUNK_WIDTH:0] fold_once;
  wire [CHUNK_WIDTH-1:0] fold_twice;
  integer index;

  // CHUNK SUM
  always @* begin
    padded = {PADDED_WIDTH{1'b0}};
    padded[WIDTH-1:0] = value;
    chunk_sum = {SUM_WIDTH{1'b0}};
    for (index = 0; index < CHUNKS; index = index + 1) begin
      chunk_sum = chunk_sum + {{HIGH_WIDTH{1'b0}}, padded[index*CHUNK_WIDTH+:CHUNK_WIDTH]};
    end
  end

  // END-AROUND FOLDS
  // With at most 64 chunks (WIDTH up to 448) the first fold stays below 255, which the second
  // fold brings into 0..127.
  assign fold_once = {1'b0, chunk_sum[CHUNK_WIDTH-1:0]}
                   + {{(CHUNK_WIDTH + 1 - HIGH_WIDTH){1'b0}}, chunk_sum[SUM_WIDTH-1:CHUNK_WIDTH]};
  assign fold_twice = fold_once[CHUNK_WIDTH-1:0] + {{(CHUNK_WIDTH - 1) {1'b0}}, fold_once[CHUNK_WIDTH]};

  // CANONICAL FORM
  assign residue = (fold_twice == MODULUS) ? {CHUNK_WIDTH{1'b0}} : fold_twice;

endmodule
