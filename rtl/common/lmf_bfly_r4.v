// Radix-4 butterfly built from two layers of radix-2 butterflies.
`include "lmf_defs.vh"

module lmf_bfly_r4 #(
    parameter ADD_STAGES = 2,  // 1 is short of 400 MHz
    parameter META_WIDTH = 8
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   in_valid,
    input  wire                   in_mode,     // 0 forward, 1 inverse
    input  wire [`LMF_WORD_W-1:0] in_x0,
    input  wire [ `LMF_RES_W-1:0] in_x0_res,
    input  wire [`LMF_WORD_W-1:0] in_x1,
    input  wire [ `LMF_RES_W-1:0] in_x1_res,
    input  wire [`LMF_WORD_W-1:0] in_x2,
    input  wire [ `LMF_RES_W-1:0] in_x2_res,
    input  wire [`LMF_WORD_W-1:0] in_x3,
    input  wire [ `LMF_RES_W-1:0] in_x3_res,
    input  wire [`LMF_WORD_W-1:0] in_t0,       // Montgomery form
    input  wire [ `LMF_RES_W-1:0] in_t0_res,
    input  wire [`LMF_WORD_W-1:0] in_t1,
    input  wire [ `LMF_RES_W-1:0] in_t1_res,
    input  wire [`LMF_WORD_W-1:0] in_t2,
    input  wire [ `LMF_RES_W-1:0] in_t2_res,
    input  wire [`LMF_WORD_W-1:0] in_q,
    input  wire [`LMF_WORD_W-1:0] in_qinv,
    input  wire [ META_WIDTH-1:0] in_meta,
    output wire                   out_valid,
    output wire [`LMF_WORD_W-1:0] out_z0,
    output wire [ `LMF_RES_W-1:0] out_z0_res,
    output wire [`LMF_WORD_W-1:0] out_z1,
    output wire [ `LMF_RES_W-1:0] out_z1_res,
    output wire [`LMF_WORD_W-1:0] out_z2,
    output wire [ `LMF_RES_W-1:0] out_z2_res,
    output wire [`LMF_WORD_W-1:0] out_z3,
    output wire [ `LMF_RES_W-1:0] out_z3_res,
    output wire [ META_WIDTH-1:0] out_meta,
    output wire                   out_err
);

  // WIDTHS AND LATENCY
  localparam WORD_WIDTH = `LMF_WORD_W;
  localparam RES_WIDTH = `LMF_RES_W;
  localparam MODE_INVERSE = 1'b1;
  localparam MUL_LATENCY = 9;  // lmf_modmul_lane
  localparam FIRST_INPUT_STAGES = 1;
  localparam SECOND_LATENCY = 2 * ADD_STAGES + MUL_LATENCY;
  localparam FIRST_LATENCY = FIRST_INPUT_STAGES + SECOND_LATENCY;
  /* verilator lint_off UNUSEDPARAM */
  // The logic runs on valid and never reads this. It is kept for the bound checker.
  localparam LATENCY = FIRST_LATENCY + SECOND_LATENCY;
  /* verilator lint_on UNUSEDPARAM */

  // The first radix-2 pair carries the second-layer twiddles and the shared fields.
  localparam FIRST_A_META_WIDTH = 1 + 2 * WORD_WIDTH + WORD_WIDTH + RES_WIDTH + META_WIDTH;
  localparam FIRST_B_META_WIDTH = WORD_WIDTH + RES_WIDTH;
  localparam SECOND_A_META_WIDTH = 2 + META_WIDTH;

  wire                           inverse_first;

  wire                           first_a_valid;
  wire [         WORD_WIDTH-1:0] first_a_x;
  wire [          RES_WIDTH-1:0] first_a_x_res;
  wire [         WORD_WIDTH-1:0] first_a_y;
  wire [          RES_WIDTH-1:0] first_a_y_res;
  wire [ FIRST_A_META_WIDTH-1:0] first_a_meta;
  wire                           first_a_err;
  wire                           first_b_valid;
  wire [         WORD_WIDTH-1:0] first_b_x;
  wire [          RES_WIDTH-1:0] first_b_x_res;
  wire [         WORD_WIDTH-1:0] first_b_y;
  wire [          RES_WIDTH-1:0] first_b_y_res;
  wire [ FIRST_B_META_WIDTH-1:0] first_b_meta;
  wire                           first_b_err;

  wire                           mode_first;
  wire [         WORD_WIDTH-1:0] q_first;
  wire [         WORD_WIDTH-1:0] qinv_first;
  wire [         WORD_WIDTH-1:0] twiddle_a_first;
  wire [          RES_WIDTH-1:0] twiddle_a_res_first;
  wire [         META_WIDTH-1:0] meta_first;
  wire [         WORD_WIDTH-1:0] twiddle_b_first;
  wire [          RES_WIDTH-1:0] twiddle_b_res_first;
  wire                           second_valid_in;

  wire                           second_a_valid;
  wire [         WORD_WIDTH-1:0] second_a_x;
  wire [          RES_WIDTH-1:0] second_a_x_res;
  wire [         WORD_WIDTH-1:0] second_a_y;
  wire [          RES_WIDTH-1:0] second_a_y_res;
  wire [SECOND_A_META_WIDTH-1:0] second_a_meta;
  wire                           second_a_err;
  wire                           second_b_valid;
  wire [         WORD_WIDTH-1:0] second_b_x;
  wire [          RES_WIDTH-1:0] second_b_x_res;
  wire [         WORD_WIDTH-1:0] second_b_y;
  wire [          RES_WIDTH-1:0] second_b_y_res;
  wire                           second_b_meta;
  wire                           second_b_err;

  wire                           mode_second;
  wire                           first_a_err_carried;
  wire                           inverse_second;

  // FIRST LAYER
  // In both modes the second layer takes the two X outputs as one pair and the two Y outputs as
  // the other, so the mode only swaps x1 with x2 here and z1 with z2 at the end. The first layer
  // registers its inputs to keep the port delay away from the adders and residue trees.
  assign inverse_first = (in_mode == MODE_INVERSE);

  lmf_bfly_r2 #(
      .INPUT_STAGES(FIRST_INPUT_STAGES),
      .ADD_STAGES  (ADD_STAGES),
      .META_WIDTH  (FIRST_A_META_WIDTH)
  ) u_first_a (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_mode(in_mode),
      .in_a(in_x0),
      .in_a_res(in_x0_res),
      .in_b(inverse_first ? in_x1 : in_x2),
      .in_b_res(inverse_first ? in_x1_res : in_x2_res),
      .in_w(inverse_first ? in_t1 : in_t0),
      .in_w_res(inverse_first ? in_t1_res : in_t0_res),
      .in_q(in_q),
      .in_qinv(in_qinv),
      .in_meta({
        in_mode,
        in_q,
        in_qinv,
        inverse_first ? in_t0 : in_t1,
        inverse_first ? in_t0_res : in_t1_res,
        in_meta
      }),
      .out_valid(first_a_valid),
      .out_x(first_a_x),
      .out_x_res(first_a_x_res),
      .out_y(first_a_y),
      .out_y_res(first_a_y_res),
      .out_meta(first_a_meta),
      .out_err(first_a_err)
  );

  lmf_bfly_r2 #(
      .INPUT_STAGES(FIRST_INPUT_STAGES),
      .ADD_STAGES  (ADD_STAGES),
      .META_WIDTH  (FIRST_B_META_WIDTH)
  ) u_first_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_mode  (in_mode),
      .in_a     (inverse_first ? in_x2 : in_x1),
      .in_a_res (inverse_first ? in_x2_res : in_x1_res),
      .in_b     (in_x3),
      .in_b_res (in_x3_res),
      .in_w     (inverse_first ? in_t2 : in_t0),
      .in_w_res (inverse_first ? in_t2_res : in_t0_res),
      .in_q     (in_q),
      .in_qinv  (in_qinv),
      .in_meta  ({inverse_first ? in_t0 : in_t2, inverse_first ? in_t0_res : in_t2_res}),
      .out_valid(first_b_valid),
      .out_x    (first_b_x),
      .out_x_res(first_b_x_res),
      .out_y    (first_b_y),
      .out_y_res(first_b_y_res),
      .out_meta (first_b_meta),
      .out_err  (first_b_err)
  );

  assign {mode_first, q_first, qinv_first, twiddle_a_first, twiddle_a_res_first, meta_first} =
      first_a_meta;
  assign {twiddle_b_first, twiddle_b_res_first} = first_b_meta;
  assign second_valid_in = first_a_valid || first_b_valid;

  // SECOND LAYER
  lmf_bfly_r2 #(
      .ADD_STAGES(ADD_STAGES),
      .META_WIDTH(SECOND_A_META_WIDTH)
  ) u_second_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (second_valid_in),
      .in_mode  (mode_first),
      .in_a     (first_a_x),
      .in_a_res (first_a_x_res),
      .in_b     (first_b_x),
      .in_b_res (first_b_x_res),
      .in_w     (twiddle_a_first),
      .in_w_res (twiddle_a_res_first),
      .in_q     (q_first),
      .in_qinv  (qinv_first),
      .in_meta  ({mode_first, first_a_err, meta_first}),
      .out_valid(second_a_valid),
      .out_x    (second_a_x),
      .out_x_res(second_a_x_res),
      .out_y    (second_a_y),
      .out_y_res(second_a_y_res),
      .out_meta (second_a_meta),
      .out_err  (second_a_err)
  );

  lmf_bfly_r2 #(
      .ADD_STAGES(ADD_STAGES),
      .META_WIDTH(1)
  ) u_second_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (second_valid_in),
      .in_mode  (mode_first),
      .in_a     (first_a_y),
      .in_a_res (first_a_y_res),
      .in_b     (first_b_y),
      .in_b_res (first_b_y_res),
      .in_w     (twiddle_b_first),
      .in_w_res (twiddle_b_res_first),
      .in_q     (q_first),
      .in_qinv  (qinv_first),
      .in_meta  (first_b_err),
      .out_valid(second_b_valid),
      .out_x    (second_b_x),
      .out_x_res(second_b_x_res),
      .out_y    (second_b_y),
      .out_y_res(second_b_y_res),
      .out_meta (second_b_meta),
      .out_err  (second_b_err)
  );

  assign {mode_second, first_a_err_carried, out_meta} = second_a_meta;

  // OUTPUT ORDER
  // Forward z1 and z2 are the first pair's Y and the second pair's X, inverse the other way.
  assign inverse_second = (mode_second == MODE_INVERSE);

  assign out_z0 = second_a_x;
  assign out_z0_res = second_a_x_res;
  assign out_z1 = inverse_second ? second_b_x : second_a_y;
  assign out_z1_res = inverse_second ? second_b_x_res : second_a_y_res;
  assign out_z2 = inverse_second ? second_a_y : second_b_x;
  assign out_z2_res = inverse_second ? second_a_y_res : second_b_x_res;
  assign out_z3 = second_b_y;
  assign out_z3_res = second_b_y_res;

  assign out_valid = second_a_valid || second_b_valid;
  assign out_err = out_valid && (second_a_err || second_b_err || first_a_err_carried
      || second_b_meta);

endmodule
