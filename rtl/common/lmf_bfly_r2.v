// Radix-2 butterfly, forward Cooley-Tukey or inverse Gentleman-Sande per word.
`include "lmf_defs.vh"

module lmf_bfly_r2 #(
    parameter INPUT_STAGES = 0,  // 0 or 1, a register on every input
    parameter ADD_STAGES   = 1,
    parameter META_WIDTH   = 8
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   in_valid,
    input  wire                   in_mode,    // 0 forward, 1 inverse
    input  wire [`LMF_WORD_W-1:0] in_a,
    input  wire [ `LMF_RES_W-1:0] in_a_res,
    input  wire [`LMF_WORD_W-1:0] in_b,
    input  wire [ `LMF_RES_W-1:0] in_b_res,
    input  wire [`LMF_WORD_W-1:0] in_w,       // Montgomery form, w * 2^32 mod q
    input  wire [ `LMF_RES_W-1:0] in_w_res,
    input  wire [`LMF_WORD_W-1:0] in_q,
    input  wire [`LMF_WORD_W-1:0] in_qinv,
    input  wire [ META_WIDTH-1:0] in_meta,
    output wire                   out_valid,
    output wire [`LMF_WORD_W-1:0] out_x,
    output wire [ `LMF_RES_W-1:0] out_x_res,
    output wire [`LMF_WORD_W-1:0] out_y,
    output wire [ `LMF_RES_W-1:0] out_y_res,
    output wire [ META_WIDTH-1:0] out_meta,
    output wire                   out_err
);

  // WIDTHS AND LATENCY
  localparam WORD_WIDTH = `LMF_WORD_W;
  localparam RES_WIDTH = `LMF_RES_W;
  localparam MODE_INVERSE = 1'b1;
  localparam MUL_LATENCY = 9;  // lmf_modmul_lane
  /* verilator lint_off UNUSEDPARAM */
  // The logic runs on valid and never reads this. It is kept for the bound checker.
  localparam LATENCY = INPUT_STAGES + 2 * ADD_STAGES + MUL_LATENCY;
  /* verilator lint_on UNUSEDPARAM */

  // Words that ride along with each stage, packed into the meta field of the stage's first unit.
  // An input register adds its check result on top of the first-stage fields.
  localparam FIELDS_WIDTH = 1 + 2 * WORD_WIDTH + META_WIDTH;
  localparam FIRST_META_WIDTH = INPUT_STAGES + FIELDS_WIDTH;
  localparam TWIDDLE_META_WIDTH = WORD_WIDTH + RES_WIDTH;
  localparam MUL_META_WIDTH = 2 + WORD_WIDTH + WORD_WIDTH + RES_WIDTH + META_WIDTH;

  localparam [WORD_WIDTH-1:0] ZERO_WORD = {WORD_WIDTH{1'b0}};
  localparam [RES_WIDTH-1:0] ZERO_RES = {RES_WIDTH{1'b0}};

  wire                          valid_input;
  wire                          mode_input;
  wire [        WORD_WIDTH-1:0] a_input;
  wire [         RES_WIDTH-1:0] a_res_input;
  wire [        WORD_WIDTH-1:0] b_input;
  wire [         RES_WIDTH-1:0] b_res_input;
  wire [        WORD_WIDTH-1:0] w_input;
  wire [         RES_WIDTH-1:0] w_res_input;
  wire [        WORD_WIDTH-1:0] q_input;
  wire [  FIRST_META_WIDTH-1:0] first_meta_input;

  wire                          inverse_first;
  wire                          add_first_valid;
  wire [        WORD_WIDTH-1:0] add_first_result;
  wire [         RES_WIDTH-1:0] add_first_result_res;
  wire [  FIRST_META_WIDTH-1:0] add_first_meta;
  wire                          add_first_err;
  wire                          sub_first_valid;
  wire [        WORD_WIDTH-1:0] sub_first_result;
  wire [         RES_WIDTH-1:0] sub_first_result_res;
  wire [TWIDDLE_META_WIDTH-1:0] sub_first_meta;
  wire                          sub_first_err;

  wire                          mode_first;
  wire [        WORD_WIDTH-1:0] q_first;
  wire [        WORD_WIDTH-1:0] qinv_first;
  wire [        META_WIDTH-1:0] meta_first;
  wire [        WORD_WIDTH-1:0] w_first;
  wire [         RES_WIDTH-1:0] w_res_first;
  wire                          input_err_first;

  wire                          mul_valid;
  wire [        WORD_WIDTH-1:0] mul_p;
  wire [         RES_WIDTH-1:0] mul_p_res;
  wire [    MUL_META_WIDTH-1:0] mul_meta;
  wire                          mul_err;
  wire                          err_carried;
  wire                          mode_mul;
  wire [        WORD_WIDTH-1:0] q_mul;
  wire [        WORD_WIDTH-1:0] other_mul;
  wire [         RES_WIDTH-1:0] other_res_mul;
  wire [        META_WIDTH-1:0] meta_mul;
  wire                          inverse_second;

  wire                          add_second_valid;
  wire                          add_second_err;
  wire                          sub_second_valid;
  wire                          sub_second_err;
  wire                          err_second;

  // INPUT REGISTER
  // The data words are checked against their residues in the first stage, but nothing covers the
  // mode, q, qinv or meta fields, so one parity bit over them crosses the register with them.
  generate
    if (INPUT_STAGES == 1) begin : g_input
      reg                   valid_reg;
      reg                   shadow_reg;  // second copy of valid
      reg                   parity_reg;
      reg                   mode_reg;
      reg  [WORD_WIDTH-1:0] a_reg;
      reg  [ RES_WIDTH-1:0] a_res_reg;
      reg  [WORD_WIDTH-1:0] b_reg;
      reg  [ RES_WIDTH-1:0] b_res_reg;
      reg  [WORD_WIDTH-1:0] w_reg;
      reg  [ RES_WIDTH-1:0] w_res_reg;
      reg  [WORD_WIDTH-1:0] q_reg;
      reg  [WORD_WIDTH-1:0] qinv_reg;
      reg  [META_WIDTH-1:0] meta_reg;

      wire                  input_err;

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg  <= 1'b0;
          shadow_reg <= 1'b0;
        end else begin
          valid_reg  <= in_valid;
          shadow_reg <= in_valid;
        end
      end

      always @(posedge clk) begin
        parity_reg <= (^{in_mode, in_q, in_qinv, in_meta});
        mode_reg <= in_mode;
        a_reg <= in_a;
        a_res_reg <= in_a_res;
        b_reg <= in_b;
        b_res_reg <= in_b_res;
        w_reg <= in_w;
        w_res_reg <= in_w_res;
        q_reg <= in_q;
        qinv_reg <= in_qinv;
        meta_reg <= in_meta;
      end

      assign input_err = (valid_reg ^ shadow_reg)
          || ((^{mode_reg, q_reg, qinv_reg, meta_reg}) ^ parity_reg);

      assign valid_input = valid_reg || shadow_reg;
      assign mode_input = mode_reg;
      assign a_input = a_reg;
      assign a_res_input = a_res_reg;
      assign b_input = b_reg;
      assign b_res_input = b_res_reg;
      assign w_input = w_reg;
      assign w_res_input = w_res_reg;
      assign q_input = q_reg;
      assign first_meta_input = {input_err, mode_reg, q_reg, qinv_reg, meta_reg};
    end else begin : g_direct
      assign valid_input = in_valid;
      assign mode_input = in_mode;
      assign a_input = in_a;
      assign a_res_input = in_a_res;
      assign b_input = in_b;
      assign b_res_input = in_b_res;
      assign w_input = in_w;
      assign w_res_input = in_w_res;
      assign q_input = in_q;
      assign first_meta_input = {in_mode, in_q, in_qinv, in_meta};
    end
  endgenerate

  // FIRST STAGE
  // Forward words pass through as a + 0 and b - 0, so every path goes through a checked unit.
  assign inverse_first = (mode_input == MODE_INVERSE);

  lmf_modadd #(
      .STAGES    (ADD_STAGES),
      .META_WIDTH(FIRST_META_WIDTH)
  ) u_add_first (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (valid_input),
      .in_a          (a_input),
      .in_a_res      (a_res_input),
      .in_b          (inverse_first ? b_input : ZERO_WORD),
      .in_b_res      (inverse_first ? b_res_input : ZERO_RES),
      .in_q          (q_input),
      .in_meta       (first_meta_input),
      .out_valid     (add_first_valid),
      .out_result    (add_first_result),
      .out_result_res(add_first_result_res),
      .out_meta      (add_first_meta),
      .out_err       (add_first_err)
  );

  lmf_modsub #(
      .STAGES    (ADD_STAGES),
      .META_WIDTH(TWIDDLE_META_WIDTH)
  ) u_sub_first (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (valid_input),
      .in_a          (inverse_first ? a_input : b_input),
      .in_a_res      (inverse_first ? a_res_input : b_res_input),
      .in_b          (inverse_first ? b_input : ZERO_WORD),
      .in_b_res      (inverse_first ? b_res_input : ZERO_RES),
      .in_q          (q_input),
      .in_meta       ({w_input, w_res_input}),
      .out_valid     (sub_first_valid),
      .out_result    (sub_first_result),
      .out_result_res(sub_first_result_res),
      .out_meta      (sub_first_meta),
      .out_err       (sub_first_err)
  );

  assign {mode_first, q_first, qinv_first, meta_first} = add_first_meta[FIELDS_WIDTH-1:0];
  assign input_err_first = (INPUT_STAGES == 1) && add_first_meta[FIRST_META_WIDTH-1];
  assign {w_first, w_res_first} = sub_first_meta;

  // MULTIPLIER
  lmf_modmul_lane #(
      .META_WIDTH(MUL_META_WIDTH)
  ) u_mul (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(add_first_valid || sub_first_valid),
      .in_a(sub_first_result),
      .in_a_res(sub_first_result_res),
      .in_b(w_first),
      .in_b_res(w_res_first),
      .in_q(q_first),
      .in_qinv(qinv_first),
      .in_meta({
        add_first_err || sub_first_err || input_err_first,
        mode_first,
        q_first,
        add_first_result,
        add_first_result_res,
        meta_first
      }),
      .out_valid(mul_valid),
      .out_p(mul_p),
      .out_p_res(mul_p_res),
      .out_meta(mul_meta),
      .out_err(mul_err)
  );

  assign {err_carried, mode_mul, q_mul, other_mul, other_res_mul, meta_mul} = mul_meta;

  // SECOND STAGE
  // Inverse words pass through as (a + b) + 0 and product - 0.
  assign inverse_second = (mode_mul == MODE_INVERSE);

  lmf_modadd #(
      .STAGES    (ADD_STAGES),
      .META_WIDTH(META_WIDTH)
  ) u_add_second (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (mul_valid),
      .in_a          (other_mul),
      .in_a_res      (other_res_mul),
      .in_b          (inverse_second ? ZERO_WORD : mul_p),
      .in_b_res      (inverse_second ? ZERO_RES : mul_p_res),
      .in_q          (q_mul),
      .in_meta       (meta_mul),
      .out_valid     (add_second_valid),
      .out_result    (out_x),
      .out_result_res(out_x_res),
      .out_meta      (out_meta),
      .out_err       (add_second_err)
  );

  lmf_modsub #(
      .STAGES    (ADD_STAGES),
      .META_WIDTH(1)
  ) u_sub_second (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (mul_valid),
      .in_a          (inverse_second ? mul_p : other_mul),
      .in_a_res      (inverse_second ? mul_p_res : other_res_mul),
      .in_b          (inverse_second ? ZERO_WORD : mul_p),
      .in_b_res      (inverse_second ? ZERO_RES : mul_p_res),
      .in_q          (q_mul),
      .in_meta       (err_carried || mul_err),
      .out_valid     (sub_second_valid),
      .out_result    (out_y),
      .out_result_res(out_y_res),
      .out_meta      (err_second),
      .out_err       (sub_second_err)
  );

  // OUTPUTS
  assign out_valid = add_second_valid || sub_second_valid;
  assign out_err   = out_valid && (add_second_err || sub_second_err || err_second);

endmodule
