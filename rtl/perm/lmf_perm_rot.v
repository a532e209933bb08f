// Barrel rotator of the permutation unit, followed by an optional bit reversal of the lanes.
module lmf_perm_rot #(
    parameter LANES = 256,
    parameter WIDTH = 40,
    parameter SIDE_WIDTH = 8,
    parameter META_WIDTH = 8
) (
    input wire clk,
    input wire rst_n,

    input wire                     in_valid,
    input wire [  LANES*WIDTH-1:0] in_lanes,
    input wire [   SIDE_WIDTH-1:0] in_side,   // per-lane tags, not rotated
    input wire [   META_WIDTH-1:0] in_meta,
    input wire [$clog2(LANES)-1:0] amount,
    input wire                     bitrev,

    output wire                   out_valid,
    output wire [LANES*WIDTH-1:0] out_lanes,
    output wire [ SIDE_WIDTH-1:0] out_side,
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
  reg  [ SIDE_WIDTH-1:0] side_reg;
  reg  [ META_WIDTH-1:0] meta_reg;
  wire [LANES*WIDTH-1:0] level     [0:LANE_LOG];
  wire [LANES*WIDTH-1:0] reversed;

  genvar lane;
  genvar step;

  // ROTATION
  // Word p moves to lane p + amount.
  assign level[0] = in_lanes;

  generate
    for (step = 0; step < LANE_LOG; step = step + 1) begin : g_stage
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        localparam FROM = (lane + LANES - (1 << step)) % LANES;
        assign level[step+1][lane*WIDTH+:WIDTH] = amount[step]
            ? level[step][FROM*WIDTH+:WIDTH] : level[step][lane*WIDTH+:WIDTH];
      end
    end
  endgenerate

  // BIT REVERSAL
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_reverse
      localparam MIRROR = mirror_index(lane);
      assign reversed[lane*WIDTH+:WIDTH] = level[LANE_LOG][MIRROR*WIDTH+:WIDTH];
    end
  endgenerate

  // OUTPUT REGISTER
  always @(posedge clk) begin
    if (!rst_n) valid_reg <= 1'b0;
    else valid_reg <= in_valid;
  end

  always @(posedge clk) begin
    lanes_reg <= bitrev ? reversed : level[LANE_LOG];
    side_reg  <= in_side;
    meta_reg  <= in_meta;
  end

  assign out_valid = valid_reg;
  assign out_lanes = lanes_reg;
  assign out_side  = side_reg;
  assign out_meta  = meta_reg;

endmodule
