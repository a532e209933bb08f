// Fixed delay line with a reset valid bit beside the payload.
module lmf_ntt_delay #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    output wire [WIDTH-1:0] out_data
);

  wire [  DEPTH:0] valid_chain;
  wire [WIDTH-1:0] data_chain  [0:DEPTH];

  assign valid_chain[0] = in_valid;
  assign data_chain[0]  = in_data;

  // Stages are separate registers, not an array, so synthesis never sees a memory here.
  genvar stage;
  generate
    for (stage = 0; stage < DEPTH; stage = stage + 1) begin : g_stage
      reg             valid_reg;
      reg [WIDTH-1:0] data_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg <= 1'b0;
        end else begin
          valid_reg <= valid_chain[stage];
        end
      end

      // payload loads only behind a valid bit
      always @(posedge clk) begin
        if (valid_chain[stage]) data_reg <= data_chain[stage];
      end

      assign valid_chain[stage+1] = valid_reg;
      assign data_chain[stage+1]  = data_reg;
    end
  endgenerate

  assign out_valid = valid_chain[DEPTH];
  assign out_data  = data_chain[DEPTH];

endmodule
