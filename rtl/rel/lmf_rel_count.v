// Saturating fault counters, one per source.
`include "lmf_defs.vh"

module lmf_rel_count #(
    parameter INC_W = 5
) (
    input wire clk,
    input wire rst_n,

    input  wire [`LMF_SOURCES*INC_W-1:0] inc,    // events per source in this cycle
    input  wire [      `LMF_SOURCES-1:0] clear,
    output wire [   `LMF_SOURCES*32-1:0] count
);

  localparam SOURCES = `LMF_SOURCES;
  localparam COUNT_W = 32;

  reg [SOURCES*INC_W-1:0] inc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      inc_reg <= {(SOURCES * INC_W) {1'b0}};
    end else begin
      inc_reg <= inc;
    end
  end

  // COUNTERS
  // A clear keeps the events of its own cycle, which were reported two cycles earlier.
  genvar s;
  generate
    for (s = 0; s < SOURCES; s = s + 1) begin : g_counter
      reg  [COUNT_W-1:0] count_reg;
      wire [  COUNT_W:0] sum;

      assign sum = {1'b0, count_reg} + {{(COUNT_W + 1 - INC_W) {1'b0}}, inc_reg[s*INC_W+:INC_W]};

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg <= {COUNT_W{1'b0}};
        end else if (clear[s]) begin
          count_reg <= {{(COUNT_W - INC_W) {1'b0}}, inc_reg[s*INC_W+:INC_W]};
        end else if (sum[COUNT_W]) begin
          count_reg <= {COUNT_W{1'b1}};
        end else begin
          count_reg <= sum[COUNT_W-1:0];
        end
      end

      assign count[s*COUNT_W+:COUNT_W] = count_reg;
    end
  endgenerate

endmodule
