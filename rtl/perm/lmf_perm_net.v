// Lane network of the permutation unit: an optional bit reversal, then butterfly stages that move
// lane p to lane kappa * p modulo LANES.
module lmf_perm_net #(
    parameter LANES = 256,
    parameter WIDTH = 40,
    parameter META_WIDTH = 8
) (
    input wire clk,
    input wire rst_n,

    input wire                   in_valid,
    input wire [LANES*WIDTH-1:0] in_lanes,
    input wire [ META_WIDTH-1:0] in_meta,
    input wire                   bitrev,
    input wire [      LANES-3:0] ctrl,

    output wire                   out_valid,
    output wire [LANES*WIDTH-1:0] out_lanes,
    output wire [ META_WIDTH-1:0] out_meta
);

  localparam LANE_LOG = $clog2(LANES);

  function integer mirror_index;
    input integer index;
    integer position;
    begin
      mirror_index = 0;
      for (position = 0; position < LANE_LOG; position = position + 1) begin
        if (((index >> position) & 1) != 0) begin
          mirror_index = mirror_index | (1 << (LANE_LOG - 1 - position));
        end
      end
    end
  endfunction

  reg                    valid_reg;
  reg  [LANES*WIDTH-1:0] lanes_reg;
  reg  [ META_WIDTH-1:0] meta_reg;
  wire [LANES*WIDTH-1:0] level     [0:LANE_LOG-1];

  genvar lane;
  genvar step;

  // BIT REVERSAL
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_reverse
      localparam MIRROR = mirror_index(lane);
      assign level[0][lane*WIDTH+:WIDTH] = bitrev ? in_lanes[MIRROR*WIDTH+:WIDTH]
                                                  : in_lanes[lane*WIDTH+:WIDTH];
    end
  endgenerate

  // BUTTERFLY STAGES
  // Stages run from the top lane bit down to bit 1. A stage flips bit b of a word's lane when
  // bit b of kappa times the word's lower lane bits is set, and those bits are still unchanged.
  generate
    for (step = 0; step < LANE_LOG - 1; step = step + 1) begin : g_stage
      localparam BIT = LANE_LOG - 1 - step;
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        localparam PARTNER = lane ^ (1 << BIT);
        localparam LOW = lane % (1 << BIT);
        assign level[step+1][lane*WIDTH+:WIDTH] = ctrl[(1<<BIT)-2+LOW]
            ? level[step][PARTNER*WIDTH+:WIDTH] : level[step][lane*WIDTH+:WIDTH];
      end
    end
  endgenerate

  // OUTPUT REGISTER
  always @(posedge clk) begin
    if (!rst_n) valid_reg <= 1'b0;
    else valid_reg <= in_valid;
  end

  always @(posedge clk) begin
    lanes_reg <= level[LANE_LOG-1];
    meta_reg  <= in_meta;
  end

  assign out_valid = valid_reg;
  assign out_lanes = lanes_reg;
  assign out_meta  = meta_reg;

endmodule
