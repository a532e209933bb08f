// SECDED encoder for any width, one Hsiao (39,32) code per 32-bit chunk.
module lmf_mmu_ecc_enc #(
    parameter WIDTH = 32,
    parameter CHUNKS = (WIDTH + 31) / 32,
    parameter CODE_WIDTH = WIDTH + 7 * CHUNKS
) (
    input  wire [     WIDTH-1:0] data,
    output wire [CODE_WIDTH-1:0] code
);

  localparam PADDED = 32 * CHUNKS;

  reg [PADDED-1:0] padded;
  // Only the check bits of each chunk are kept, the data bits are the input itself.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [39*CHUNKS-1:0] chunk_code;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    padded = {PADDED{1'b0}};
    padded[WIDTH-1:0] = data;
  end

  genvar chunk;
  generate
    for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin : g_chunk
      lmf_secded_enc u_enc (
          .data(padded[32*chunk+:32]),
          .code(chunk_code[39*chunk+:39])
      );
      assign code[WIDTH+7*chunk+:7] = chunk_code[39*chunk+32+:7];
    end
  endgenerate

  assign code[WIDTH-1:0] = data;

endmodule
