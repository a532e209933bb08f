// One radix-2 butterfly on scratchpad lanes, with the poison flag carried in the meta field.
`include "lmf_defs.vh"
`include "lmf_ntt_defs.vh"

module lmf_ntt_bfly (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     in_valid,
    input  wire                     in_inverse,
    input  wire [  `LMF_LANE_W-1:0] in_a,
    input  wire [  `LMF_LANE_W-1:0] in_b,
    input  wire [`LMF_NTT_TW_W-1:0] in_w,
    input  wire [  `LMF_WORD_W-1:0] in_q,
    input  wire [  `LMF_WORD_W-1:0] in_qinv,
    output wire [  `LMF_LANE_W-1:0] out_x,
    output wire [  `LMF_LANE_W-1:0] out_y,
    output wire                     out_err
);

  localparam WORD_W = `LMF_WORD_W;
  localparam RES_W = `LMF_RES_W;

  wire              poison;
  wire              bfly_unused_valid;
  wire              out_poison;
  wire [WORD_W-1:0] x;
  wire [ RES_W-1:0] x_res;
  wire [WORD_W-1:0] y;
  wire [ RES_W-1:0] y_res;

  // A poisoned input poisons both results, whichever direction.
  assign poison = in_a[`LMF_LANE_W-1] || in_b[`LMF_LANE_W-1];

  lmf_bfly_r2 #(
      .INPUT_STAGES(1),
      .ADD_STAGES  (2),
      .META_WIDTH  (1)
  ) u_bfly (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_mode  (in_inverse ? `LMF_MODE_INVERSE : `LMF_MODE_FORWARD),
      .in_a     (in_a[WORD_W-1:0]),
      .in_a_res (in_a[WORD_W+:RES_W]),
      .in_b     (in_b[WORD_W-1:0]),
      .in_b_res (in_b[WORD_W+:RES_W]),
      .in_w     (in_w[WORD_W-1:0]),
      .in_w_res (in_w[WORD_W+:RES_W]),
      .in_q     (in_q),
      .in_qinv  (in_qinv),
      .in_meta  (poison),
      .out_valid(bfly_unused_valid),
      .out_x    (x),
      .out_x_res(x_res),
      .out_y    (y),
      .out_y_res(y_res),
      .out_meta (out_poison),
      .out_err  (out_err)
  );

  assign out_x = {out_poison, x_res, x};
  assign out_y = {out_poison, y_res, y};

endmodule
