// SECDED decoder for any width, matching lmf_mmu_ecc_enc.
module lmf_mmu_ecc_dec #(
    parameter WIDTH = 32,
    parameter CHUNKS = (WIDTH + 31) / 32,
    parameter CODE_WIDTH = WIDTH + 7 * CHUNKS
) (
    input  wire [CODE_WIDTH-1:0] code,
    output wire [     WIDTH-1:0] data,
    output wire                  corrected,
    output wire                  uncorrectable
);

  localparam PADDED = 32 * CHUNKS;

  reg  [PADDED-1:0] padded;
  wire [PADDED-1:0] fixed;
  wire [CHUNKS-1:0] single;
  wire [CHUNKS-1:0] multiple;

  always @* begin
    padded = {PADDED{1'b0}};
    padded[WIDTH-1:0] = code[WIDTH-1:0];
  end

  genvar chunk;
  generate
    for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin : g_chunk
      lmf_secded_dec u_dec (
          .code  ({code[WIDTH+7*chunk+:7], padded[32*chunk+:32]}),
          .data  (fixed[32*chunk+:32]),
          .single(single[chunk]),
          .double(multiple[chunk])
      );
    end
  endgenerate

  assign data = fixed[WIDTH-1:0];
  assign corrected = |single;
  assign uncorrectable = |multiple;

  generate
    if (PADDED > WIDTH) begin : g_pad
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_pad = ^fixed[PADDED-1:WIDTH];
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

endmodule
