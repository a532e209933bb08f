// Network input of the permutation unit: the row register, and the AUTO_COEF staging groups
// with their lane accumulators and bank selection.
`include "lmf_defs.vh"
`include "lmf_perm_defs.vh"

module lmf_perm_stage #(
    parameter LANES = 256
) (
    input wire clk,
    input wire rst_n,

    // operation
    input wire                         op_start,
    input wire                         op_stop,
    input wire                         op_coef,
    input wire                         op_k_three,
    input wire [                  2:0] op_shift,
    input wire [4*`LMF_PERM_IDX_W-1:0] op_row_steps,

    // lane accumulator setup
    input wire                       acc_clear,
    input wire                       acc_step,
    input wire [  $clog2(LANES)-1:0] acc_bit,
    input wire [`LMF_PERM_IDX_W-1:0] acc_add_x,
    input wire [  $clog2(LANES)+1:0] acc_add_y,

    // arriving rows
    input wire                               rd_arrive,
    input wire [      LANES*`LMF_LANE_W-1:0] rd_data,
    input wire [`LMF_PERM_META_W(LANES)-1:0] rd_meta,

    // staging groups
    output wire alloc_ok,
    output wire [1:0] alloc_group,
    input wire alloc,

    // write credits
    input  wire credit_ok,
    output wire credit_take,

    // network input
    output wire                                                  front_valid,
    output wire [LANES*(`LMF_LANE_W+`LMF_PERM_TAG_W(LANES))-1:0] front_lanes,
    output wire [                   `LMF_PERM_META_W(LANES)-1:0] front_meta,

    output wire busy
);

  localparam LANE_LOG = $clog2(LANES);
  localparam PIDX_W = `LMF_PERM_PIDX_W(LANES);
  localparam TAG_W = `LMF_PERM_TAG_W(LANES);
  localparam IDX_W = `LMF_PERM_IDX_W;
  localparam Y_W = LANE_LOG + 2;
  localparam LANE_W = `LMF_LANE_W;
  localparam ROW_BITS = LANES * LANE_W;
  localparam SLOT_W = LANE_W + TAG_W;

  /* verilator lint_off UNUSEDPARAM */
  // Each stage reads only its own fields of the row control.
  `include "lmf_perm_meta.vh"
  /* verilator lint_on UNUSEDPARAM */

  // STAGING GROUPS
  // Three groups cover a group's life from its first read to its last selection, about 11 cycles,
  // so a row is read every cycle.
  localparam GROUPS = 3;
  localparam [1:0] GROUP_LAST = GROUPS - 1;
  localparam [2:0] GROUP_ROWS = 4;

  wire    [    ROW_BITS-1:0] staged           [0:4*GROUPS-1];  // group, row within the group
  reg     [      GROUPS-1:0] held_reg;
  reg     [             2:0] count_reg        [  0:GROUPS-1];
  reg     [      GROUPS-1:0] parity_reg;
  reg     [      GROUPS-1:0] last_reg;
  reg     [             1:0] alloc_group_reg;
  reg     [             1:0] select_group_reg;
  reg     [             1:0] select_bank_reg;

  // FRONT REGISTER
  reg                        front_valid_reg;
  reg     [LANES*SLOT_W-1:0] front_lanes_reg;
  reg     [      META_W-1:0] front_meta_reg;

  wire                       select;
  wire                       select_end;
  wire    [       IDX_W-1:0] advance;
  wire    [LANES*SLOT_W-1:0] selected;
  reg     [      META_W-1:0] select_meta;
  integer                    group;

  // GROUP ORDER
  // Groups are allocated by the read port when it issues the first row of a group, and
  // selected in the same order once all four rows have arrived.
  assign select = op_coef && !op_stop && held_reg[select_group_reg] && (count_reg[select_group_reg] == GROUP_ROWS)
      && credit_ok;
  assign select_end = select && (select_bank_reg == 2'b11);

  // A stop ends when the next operation is accepted, some cycles before its op_start, so the
  // groups of a stopped operation are cleared for as long as the stop lasts. Rows still arriving
  // for it are not counted.
  always @(posedge clk) begin
    if (!rst_n || op_start || op_stop) begin
      held_reg <= {GROUPS{1'b0}};
      for (group = 0; group < GROUPS; group = group + 1) count_reg[group] <= 3'd0;
      alloc_group_reg  <= 2'b00;
      select_group_reg <= 2'b00;
      select_bank_reg  <= 2'b00;
    end else begin
      if (alloc) begin
        held_reg[alloc_group_reg] <= 1'b1;
        alloc_group_reg <= (alloc_group_reg == GROUP_LAST) ? 2'b00 : alloc_group_reg + 2'b01;
      end
      for (group = 0; group < GROUPS; group = group + 1) begin
        if (select_end && select_group_reg == group[1:0]) begin
          count_reg[group] <= 3'd0;
        end else if (rd_arrive && op_coef && rd_meta[M_GROUP+:2] == group[1:0]) begin
          count_reg[group] <= count_reg[group] + 3'd1;
        end
      end
      if (select) select_bank_reg <= select_bank_reg + 2'b01;
      if (select_end) begin
        held_reg[select_group_reg] <= 1'b0;
        select_group_reg <= (select_group_reg == GROUP_LAST) ? 2'b00 : select_group_reg + 2'b01;
      end
    end
  end

  genvar place;
  generate
    for (place = 0; place < 4 * GROUPS; place = place + 1) begin : g_place
      localparam [3:0] PLACE = place;
      reg [ROW_BITS-1:0] row_reg;
      always @(posedge clk) begin
        if (rd_arrive && op_coef && {rd_meta[M_GROUP+:2], rd_meta[M_SLOT+:2]} == PLACE) begin
          row_reg <= rd_data;
        end
      end
      assign staged[place] = row_reg;
    end
  endgenerate

  always @(posedge clk) begin
    if (rd_arrive && op_coef) begin
      if (rd_meta[M_SLOT+:2] == 2'b00) begin
        parity_reg[rd_meta[M_GROUP+:2]] <= rd_meta[M_PARITY];
        last_reg[rd_meta[M_GROUP+:2]]   <= rd_meta[M_LAST];
      end
    end
  end

  // LANE ACCUMULATORS AND SELECTION
  // Lane c holds x = c k mod 2N plus 4 g L k for group g, scaled to 17 bits, and y = c k mod 4L.
  // Source row 4g + s of lane c goes to virtual row (4g + s) k + floor(c k / L) modulo 2R, so
  // for bank b the lane takes the row with s k = b - floor(c k / L) modulo 4.
  assign advance = (op_row_steps[IDX_W+:IDX_W] << 2)
      + {last_reg[select_group_reg], {(IDX_W - 1) {1'b0}}};

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam [LANE_LOG-1:0] LANE_INDEX = lane;
      reg  [ IDX_W-1:0] x_reg;
      reg  [   Y_W-1:0] y_reg;
      wire [       1:0] beta = y_reg[Y_W-1:LANE_LOG];
      wire [       1:0] slot = op_k_three ? beta - select_bank_reg : select_bank_reg - beta;
      wire [ IDX_W-1:0] target = x_reg + op_row_steps[slot*IDX_W+:IDX_W];
      wire [PIDX_W-1:0] page_left = target[IDX_W-2:LANE_LOG+2];
      wire [PIDX_W-1:0] page = page_left >> op_shift;
      wire [LANE_W-1:0] source = staged[{select_group_reg, slot}][lane*LANE_W+:LANE_W];

      always @(posedge clk) begin
        if (acc_clear || op_stop) begin
          x_reg <= {IDX_W{1'b0}};
          y_reg <= {Y_W{1'b0}};
        end else if (acc_step && ((LANE_INDEX & acc_bit) != {LANE_LOG{1'b0}})) begin
          x_reg <= x_reg + acc_add_x;
          y_reg <= y_reg + acc_add_y;
        end else if (select_end) begin
          x_reg <= x_reg + advance;
        end
      end

      assign selected[lane*SLOT_W+:SLOT_W] = {
        ^{target[IDX_W-1], page}, target[IDX_W-1], page, source
      };
    end
  endgenerate

  always @* begin
    select_meta = {META_W{1'b0}};
    select_meta[M_EMIT] = 1'b1;
    select_meta[M_PARITY] = parity_reg[select_group_reg];
    select_meta[M_BANK+:2] = select_bank_reg;
  end

  // FRONT REGISTER
  genvar word;
  generate
    for (word = 0; word < LANES; word = word + 1) begin : g_word
      always @(posedge clk) begin
        if (select) begin
          front_lanes_reg[word*SLOT_W+:SLOT_W] <= selected[word*SLOT_W+:SLOT_W];
        end else if (rd_arrive) begin
          front_lanes_reg[word*SLOT_W+:SLOT_W] <= {{TAG_W{1'b0}}, rd_data[word*LANE_W+:LANE_W]};
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      front_valid_reg <= 1'b0;
    end else begin
      front_valid_reg <= select || (rd_arrive && !op_coef);
    end
  end

  always @(posedge clk) begin
    if (select) front_meta_reg <= select_meta;
    else if (rd_arrive) front_meta_reg <= rd_meta;
  end

  // OUTPUTS
  assign alloc_ok = !held_reg[alloc_group_reg];
  assign alloc_group = alloc_group_reg;
  assign credit_take = select;
  assign front_valid = front_valid_reg;
  assign front_lanes = front_lanes_reg;
  assign front_meta = front_meta_reg;
  assign busy = ((held_reg != {GROUPS{1'b0}}) && !op_stop) || front_valid_reg;

endmodule
