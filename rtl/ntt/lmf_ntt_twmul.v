// Twiddle multipliers: lane vectors times row factors, or data times N^-1 in the scaling pass.
`include "lmf_defs.vh"
`include "lmf_ntt_defs.vh"

module lmf_ntt_twmul #(
    parameter LANES = 256
) (
    input wire clk,
    input wire rst_n,

    // lane-vector writes
    input wire                        lw_valid,
    input wire                        lw_buffer,
    input wire                        lw_vector,
    input wire [                 3:0] lw_block,
    input wire [16*`LMF_NTT_TW_W-1:0] lw_data,

    // chunk at multiplier time
    input wire                           mc_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The chunk control bus is shared by every stage, and each stage reads its own fields.
    input wire [      `LMF_NTT_CC_W-1:0] mc_data,
    input wire [        `LMF_WORD_W-1:0] mc_q,
    input wire [        `LMF_WORD_W-1:0] mc_qinv,
    input wire [        `LMF_WORD_W-1:0] mc_cnst,
    input wire [         `LMF_RES_W-1:0] mc_cnst_res,  // carried from the expander
    input wire [LANES/2*`LMF_LANE_W-1:0] mc_words,     // chunk data, scaling pass only

    // chunk at launch time
    input  wire                             lc_valid,
    input  wire [        `LMF_NTT_CC_W-1:0] lc_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [LANES/4*`LMF_NTT_TW_W-1:0] tw_first,    // layer-1 twiddles at launch
    output wire [LANES/4*`LMF_NTT_TW_W-1:0] tw_second,   // layer-2 twiddles at launch (radix-2)
    output wire [LANES/4*`LMF_NTT_TW_W-1:0] tw_late,     // layer-2 twiddles, one layer later
    output wire [  LANES/2*`LMF_LANE_W-1:0] scaled,      // scaled chunk data at launch
    output wire [                      1:0] err_residue
);

  localparam MULS = LANES / 2;
  localparam QUARTER = LANES / 4;
  localparam EIGHTH = LANES / 8;
  localparam BLOCKS = LANES / 16;
  localparam WORD_W = `LMF_WORD_W;
  localparam RES_W = `LMF_RES_W;
  localparam LANE_W = `LMF_LANE_W;
  localparam TW_W = `LMF_NTT_TW_W;
  localparam BFLY_LAT = `LMF_NTT_BFLY_LAT;

  wire                       mc_radix4;
  wire                       mc_scale;
  wire    [             2:0] mc_t;
  wire                       mc_buffer;
  wire    [        TW_W-1:0] mc_p0;
  wire    [        TW_W-1:0] mc_p1;
  wire    [        TW_W-1:0] mc_p2;
  wire    [  LANES*TW_W-1:0] first_vector;
  wire    [  LANES*TW_W-1:0] second_vector;
  wire    [        MULS-1:0] mul_unused_valid;
  wire                       late_unused_valid;
  wire    [        MULS-1:0] mul_err;
  wire    [ MULS*WORD_W-1:0] mul_p;
  wire    [  MULS*RES_W-1:0] mul_p_res;
  wire    [        MULS-1:0] mul_poison;
  wire                       lc_radix4;
  wire                       lc_inverse;
  wire                       lc_scale;
  wire                       lc_op;
  wire    [QUARTER*TW_W-1:0] late_in;
  reg                        err_any;
  reg     [             1:0] err_reg;
  wire    [  LANES*TW_W-1:0] lane_vector       [0:3];
  integer                    index;
  genvar mul;
  genvar unit;
  genvar slot;

  // LANE VECTORS (buffer, vector)
  generate
    for (slot = 0; slot < 4; slot = slot + 1) begin : g_vector
      reg [LANES*TW_W-1:0] vector_reg;

      always @(posedge clk) begin
        if (lw_valid && {lw_buffer, lw_vector} == slot) begin
          for (index = 0; index < BLOCKS; index = index + 1) begin
            if (lw_block == index[3:0]) begin
              vector_reg[index*16*TW_W+:16*TW_W] <= lw_data;
            end
          end
        end
      end

      assign lane_vector[slot] = vector_reg;
    end
  endgenerate

  // CHUNK FIELDS
  assign mc_radix4 = mc_data[`LMF_NTT_GD_R4];
  assign mc_scale = mc_data[`LMF_NTT_GD_SCALE];
  assign mc_buffer = mc_data[`LMF_NTT_GD_LBUF];
  assign mc_t = mc_data[`LMF_NTT_CC_T+:3];
  assign mc_p0 = mc_data[`LMF_NTT_GD_P0+:TW_W];
  assign mc_p1 = mc_data[`LMF_NTT_GD_P1+:TW_W];
  assign mc_p2 = mc_data[`LMF_NTT_GD_P2+:TW_W];
  assign first_vector = mc_buffer ? lane_vector[2] : lane_vector[0];
  assign second_vector = mc_buffer ? lane_vector[3] : lane_vector[1];


  // MULTIPLIERS
  // Radix-4 uses the first three eighths of the multipliers (t0, t1, t2 of each radix-4
  // butterfly), radix-2 uses all of them for t0, and the scaling pass multiplies data instead.
  generate
    for (mul = 0; mul < MULS; mul = mul + 1) begin : g_mul
      reg [TW_W-1:0] operand_a;
      reg [TW_W-1:0] operand_b;
      reg            active;
      reg            poison;

      always @* begin
        active = mc_valid;
        poison = 1'b0;
        if (mc_scale) begin
          operand_a = {mc_words[mul*LANE_W+WORD_W+:RES_W], mc_words[mul*LANE_W+:WORD_W]};
          operand_b = {mc_cnst_res, mc_cnst};
          poison = mc_words[mul*LANE_W+LANE_W-1];
        end else if (mc_radix4) begin
          if (mul < EIGHTH) begin
            operand_a = first_vector[({29'd0, mc_t}*EIGHTH+mul%EIGHTH)*TW_W+:TW_W];
            operand_b = mc_p0;
          end else begin
            operand_a = second_vector[({29'd0, mc_t}*EIGHTH+mul%EIGHTH)*TW_W+:TW_W];
            operand_b = (mul < QUARTER) ? mc_p1 : mc_p2;
          end
          active = mc_valid && (mul < 3 * EIGHTH);
        end else begin
          operand_a = first_vector[({29'd0, mc_t}*MULS+mul)*TW_W+:TW_W];
          operand_b = mc_p0;
        end
      end

      wire [WORD_W-1:0] product;
      wire [ RES_W-1:0] product_res;

      lmf_modmul_lane #(
          .META_WIDTH(1)
      ) u_mul (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (active),
          .in_a     (operand_a[WORD_W-1:0]),
          .in_a_res (operand_a[TW_W-1:WORD_W]),
          .in_b     (operand_b[WORD_W-1:0]),
          .in_b_res (operand_b[TW_W-1:WORD_W]),
          .in_q     (mc_q),
          .in_qinv  (mc_qinv),
          .in_meta  (poison),
          .out_valid(mul_unused_valid[mul]),
          .out_p    (product),
          .out_p_res(product_res),
          .out_meta (mul_poison[mul]),
          .out_err  (mul_err[mul])
      );

      assign mul_p[mul*WORD_W+:WORD_W]   = product;
      assign mul_p_res[mul*RES_W+:RES_W] = product_res;
      assign scaled[mul*LANE_W+:LANE_W]  = {mul_poison[mul], product_res, product};
    end
  endgenerate

  // TWIDDLE ROUTING AT LAUNCH
  assign lc_radix4 = lc_data[`LMF_NTT_GD_R4];
  assign lc_inverse = lc_data[`LMF_NTT_GD_INV];
  assign lc_scale = lc_data[`LMF_NTT_GD_SCALE];
  assign lc_op = lc_data[`LMF_NTT_GD_OP];

  generate
    for (unit = 0; unit < QUARTER; unit = unit + 1) begin : g_unit
      localparam BFLY = unit / 2;
      localparam ODD = unit % 2;
      wire [TW_W-1:0] t0 = {mul_p_res[BFLY*RES_W+:RES_W], mul_p[BFLY*WORD_W+:WORD_W]};
      // t1 for the even unit of a radix-4 butterfly, t2 for the odd one
      wire [TW_W-1:0] t12 = {
        mul_p_res[(EIGHTH*(1+ODD)+BFLY)*RES_W+:RES_W], mul_p[(EIGHTH*(1+ODD)+BFLY)*WORD_W+:WORD_W]
      };
      wire [TW_W-1:0] own = {mul_p_res[unit*RES_W+:RES_W], mul_p[unit*WORD_W+:WORD_W]};
      wire [TW_W-1:0] upper = {
        mul_p_res[(QUARTER+unit)*RES_W+:RES_W], mul_p[(QUARTER+unit)*WORD_W+:WORD_W]
      };
      wire [TW_W-1:0] first_r4;
      wire [TW_W-1:0] late_r4;

      // forward: layer 1 takes t0, layer 2 t1 and t2; inverse: the other way round
      if (ODD == 0) begin : g_even
        assign first_r4 = lc_scale ? lc_data[`LMF_NTT_GD_P1+:TW_W] : (lc_inverse ? t12 : t0);
        assign late_r4  = lc_scale ? lc_data[`LMF_NTT_GD_P0+:TW_W] : (lc_inverse ? t0 : t12);
      end else begin : g_odd
        assign first_r4 = lc_scale ? lc_data[`LMF_NTT_GD_P2+:TW_W] : (lc_inverse ? t12 : t0);
        assign late_r4  = lc_scale ? lc_data[`LMF_NTT_GD_P0+:TW_W] : (lc_inverse ? t0 : t12);
      end

      assign tw_first[unit*TW_W+:TW_W]  = lc_radix4 ? first_r4 : own;
      assign tw_second[unit*TW_W+:TW_W] = upper;
      assign late_in[unit*TW_W+:TW_W]   = late_r4;
    end
  endgenerate

  lmf_ntt_delay #(
      .WIDTH(QUARTER * TW_W),
      .DEPTH(BFLY_LAT)
  ) u_late (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lc_valid && lc_radix4),
      .in_data  (late_in),
      .out_valid(late_unused_valid),
      .out_data (tw_late)
  );

  // ERRORS
  always @* begin
    err_any = 1'b0;
    for (index = 0; index < MULS; index = index + 1) begin
      err_any = err_any | mul_err[index];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      err_reg <= 2'b00;
    end else begin
      err_reg <= 2'b00;
      if (lc_valid && err_any) err_reg[lc_op] <= 1'b1;
    end
  end

  assign err_residue = err_reg;

endmodule
