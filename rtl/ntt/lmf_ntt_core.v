// Butterfly array: two layers of radix-2 butterflies, chained for radix-4 or side by side for radix-2.
`include "lmf_defs.vh"
`include "lmf_ntt_defs.vh"

module lmf_ntt_core #(
    parameter LANES = 256
) (
    input wire clk,
    input wire rst_n,

    // chunk at launch
    input wire                             lc_valid,
    input wire [        `LMF_NTT_CC_W-1:0] lc_data,
    input wire [    LANES*`LMF_LANE_W-1:0] lc_words,
    input wire [LANES/4*`LMF_NTT_TW_W-1:0] tw_first,
    input wire [LANES/4*`LMF_NTT_TW_W-1:0] tw_second,
    input wire [LANES/4*`LMF_NTT_TW_W-1:0] tw_late,
    input wire [        2*`LMF_WORD_W-1:0] op_q,
    input wire [        2*`LMF_WORD_W-1:0] op_qinv,

    // results
    output wire                         oc_valid,
    output wire [    `LMF_NTT_CC_W-1:0] oc_data,
    output wire [LANES*`LMF_LANE_W-1:0] oc_words,
    output wire [                  1:0] err_residue
);

  localparam UNITS = LANES / 4;
  localparam WORD_W = `LMF_WORD_W;
  localparam LANE_W = `LMF_LANE_W;
  localparam TW_W = `LMF_NTT_TW_W;
  localparam CC_W = `LMF_NTT_CC_W;
  localparam BFLY_LAT = `LMF_NTT_BFLY_LAT;

  wire                    first_out_valid;
  wire [        CC_W-1:0] first_out_data;
  wire                    second_out_valid;
  wire [        CC_W-1:0] second_out_data;
  wire                    chain;
  wire                    side;
  wire                    second_in_valid;
  wire                    second_inverse;
  wire                    second_op;
  wire                    lc_op;
  wire                    lc_radix4;
  wire                    lc_inverse;
  wire [      WORD_W-1:0] first_q;
  wire [      WORD_W-1:0] first_qinv;
  wire [      WORD_W-1:0] second_q;
  wire [      WORD_W-1:0] second_qinv;
  wire [UNITS*LANE_W-1:0] first_x;
  wire [UNITS*LANE_W-1:0] first_y;
  /* verilator lint_off UNUSEDSIGNAL */
  // An inverse radix-4 result takes one word from the neighbouring unit, so only half of each
  // of these is read across units.
  wire [UNITS*LANE_W-1:0] second_x;
  wire [UNITS*LANE_W-1:0] second_y;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       UNITS-1:0] first_err;
  wire [       UNITS-1:0] second_err;
  wire                    out_radix4;
  wire                    out_inverse;
  reg  [             1:0] err_reg;
  genvar unit;

  assign lc_op = lc_data[`LMF_NTT_GD_OP];
  assign lc_radix4 = lc_data[`LMF_NTT_GD_R4];
  assign lc_inverse = lc_data[`LMF_NTT_GD_INV];
  assign first_q = op_q[lc_op*WORD_W+:WORD_W];
  assign first_qinv = op_qinv[lc_op*WORD_W+:WORD_W];

  // CHUNK CONTROL THROUGH THE LAYERS
  lmf_ntt_delay #(
      .WIDTH(CC_W),
      .DEPTH(BFLY_LAT)
  ) u_first_control (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lc_valid),
      .in_data  (lc_data),
      .out_valid(first_out_valid),
      .out_data (first_out_data)
  );

  // Layer 2 takes the layer-1 results of a radix-4 chunk, or fresh inputs of a radix-2 chunk.
  // The read issuer spaces the two kinds so that they never meet here.
  assign chain = first_out_valid && first_out_data[`LMF_NTT_GD_R4];
  assign side = lc_valid && !lc_radix4;
  assign second_in_valid = chain || side;
  assign second_inverse = chain ? first_out_data[`LMF_NTT_GD_INV] : lc_inverse;
  assign second_op = chain ? first_out_data[`LMF_NTT_GD_OP] : lc_op;
  assign second_q = op_q[second_op*WORD_W+:WORD_W];
  assign second_qinv = op_qinv[second_op*WORD_W+:WORD_W];

  lmf_ntt_delay #(
      .WIDTH(CC_W),
      .DEPTH(BFLY_LAT)
  ) u_second_control (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chain),
      .in_data  (first_out_data),
      .out_valid(second_out_valid),
      .out_data (second_out_data)
  );

  // BUTTERFLIES
  generate
    for (unit = 0; unit < UNITS; unit = unit + 1) begin : g_unit
      localparam BFLY = unit / 2;
      localparam ODD = unit % 2;
      wire [LANE_W-1:0] a_r4;
      wire [LANE_W-1:0] b_r4;
      wire [LANE_W-1:0] first_a;
      wire [LANE_W-1:0] first_b;
      wire [LANE_W-1:0] second_a;
      wire [LANE_W-1:0] second_b;
      wire [  TW_W-1:0] second_w;
      wire [LANE_W-1:0] fx;
      wire [LANE_W-1:0] fy;
      wire [LANE_W-1:0] sx;
      wire [LANE_W-1:0] sy;

      // layer-1 pairs: forward (x0,x2) and (x1,x3), inverse (x0,x1) and (x2,x3)
      if (ODD == 0) begin : g_even
        assign a_r4 = lc_words[(4*BFLY)*LANE_W+:LANE_W];
        assign b_r4 = lc_inverse ? lc_words[(4*BFLY+1)*LANE_W+:LANE_W]
                                 : lc_words[(4*BFLY+2)*LANE_W+:LANE_W];
      end else begin : g_odd
        assign a_r4 = lc_inverse ? lc_words[(4*BFLY+2)*LANE_W+:LANE_W]
                                 : lc_words[(4*BFLY+1)*LANE_W+:LANE_W];
        assign b_r4 = lc_words[(4*BFLY+3)*LANE_W+:LANE_W];
      end

      assign first_a = lc_radix4 ? a_r4 : lc_words[(2*unit)*LANE_W+:LANE_W];
      assign first_b = lc_radix4 ? b_r4 : lc_words[(2*unit+1)*LANE_W+:LANE_W];

      // layer-2 pairs: unit 2b takes both first outputs, unit 2b+1 both second outputs
      if (ODD == 0) begin : g_chain_even
        assign second_a = chain ? first_x[(2*BFLY)*LANE_W+:LANE_W]
                                : lc_words[(2*(UNITS+unit))*LANE_W+:LANE_W];
        assign second_b = chain ? first_x[(2*BFLY+1)*LANE_W+:LANE_W]
                                : lc_words[(2*(UNITS+unit)+1)*LANE_W+:LANE_W];
      end else begin : g_chain_odd
        assign second_a = chain ? first_y[(2*BFLY)*LANE_W+:LANE_W]
                                : lc_words[(2*(UNITS+unit))*LANE_W+:LANE_W];
        assign second_b = chain ? first_y[(2*BFLY+1)*LANE_W+:LANE_W]
                                : lc_words[(2*(UNITS+unit)+1)*LANE_W+:LANE_W];
      end
      assign second_w = chain ? tw_late[unit*TW_W+:TW_W] : tw_second[unit*TW_W+:TW_W];

      lmf_ntt_bfly u_first (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (lc_valid),
          .in_inverse(lc_inverse),
          .in_a      (first_a),
          .in_b      (first_b),
          .in_w      (tw_first[unit*TW_W+:TW_W]),
          .in_q      (first_q),
          .in_qinv   (first_qinv),
          .out_x     (fx),
          .out_y     (fy),
          .out_err   (first_err[unit])
      );

      lmf_ntt_bfly u_second (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (second_in_valid),
          .in_inverse(second_inverse),
          .in_a      (second_a),
          .in_b      (second_b),
          .in_w      (second_w),
          .in_q      (second_q),
          .in_qinv   (second_qinv),
          .out_x     (sx),
          .out_y     (sy),
          .out_err   (second_err[unit])
      );

      assign first_x[unit*LANE_W+:LANE_W]  = fx;
      assign first_y[unit*LANE_W+:LANE_W]  = fy;
      assign second_x[unit*LANE_W+:LANE_W] = sx;
      assign second_y[unit*LANE_W+:LANE_W] = sy;

      // OUTPUT WORDS
      // radix-4 forward: z0 z1 from unit 2b, z2 z3 from 2b+1; inverse: z0 z2 and z1 z3
      if (ODD == 0) begin : g_out_even
        assign oc_words[(4*BFLY)*LANE_W+:LANE_W] = out_radix4 ? sx : fx;
        assign oc_words[(4*BFLY+1)*LANE_W+:LANE_W] = out_radix4 ? (out_inverse ? second_x[(unit+1)*LANE_W+:LANE_W] : sy) : fy;
      end else begin : g_out_odd
        assign oc_words[(4*BFLY+2)*LANE_W+:LANE_W] = out_radix4 ? (out_inverse ? second_y[(unit-1)*LANE_W+:LANE_W] : sx) : fx;
        assign oc_words[(4*BFLY+3)*LANE_W+:LANE_W] = out_radix4 ? sy : fy;
      end
      assign oc_words[(2*(UNITS+unit))*LANE_W+:LANE_W]   = out_radix4 ? {LANE_W{1'b0}} : sx;
      assign oc_words[(2*(UNITS+unit)+1)*LANE_W+:LANE_W] = out_radix4 ? {LANE_W{1'b0}} : sy;
    end
  endgenerate

  // RESULTS
  assign out_radix4 = second_out_valid;
  assign out_inverse = second_out_data[`LMF_NTT_GD_INV];
  assign oc_valid = second_out_valid || (first_out_valid && !first_out_data[`LMF_NTT_GD_R4]);
  assign oc_data = second_out_valid ? second_out_data : first_out_data;

  // ERRORS
  always @(posedge clk) begin
    if (!rst_n) begin
      err_reg <= 2'b00;
    end else begin
      err_reg <= 2'b00;
      if (first_out_valid && |first_err) err_reg[first_out_data[`LMF_NTT_GD_OP]] <= 1'b1;
      if (second_out_valid && |second_err) err_reg[second_out_data[`LMF_NTT_GD_OP]] <= 1'b1;
      if (first_out_valid && !first_out_data[`LMF_NTT_GD_R4] && |second_err) begin
        err_reg[first_out_data[`LMF_NTT_GD_OP]] <= 1'b1;
      end
    end
  end

  assign err_residue = err_reg;

endmodule
