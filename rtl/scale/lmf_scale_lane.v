// One scaling lane, giving an exact quotient by reciprocal, its reduction and one gadget digit.
`include "lmf_defs.vh"

module lmf_scale_lane (
    input wire clk,
    input wire rst_n,

    input wire                   in_valid,
    input wire [`LMF_LANE_W-1:0] in_word,   // {poison, residue, x}

    // constants of the word in each stage (cN is used by the logic after stage N)
    input wire [`LMF_WORD_W-1:0] c1_imm,
    input wire [ `LMF_RES_W-1:0] c1_imm_res,
    input wire [`LMF_WORD_W-1:0] c2_half,
    input wire [ `LMF_RES_W-1:0] c2_half_res,
    input wire [           43:0] c3_mu,              // floor(2^64 / q), below 2^44
    input wire [`LMF_WORD_W-1:0] c6_q,
    input wire [`LMF_WORD_W-1:0] c8_q,
    input wire [`LMF_WORD_W-1:0] c9_q,
    input wire [           11:0] c9_m,               // floor(2^32 / q)
    input wire [`LMF_WORD_W-1:0] c9_offset,          // B/2 in every digit position
    input wire [            4:0] c9_window_bits,     // b * l
    input wire [ `LMF_RES_W-1:0] c10_q_res,
    input wire [ `LMF_RES_W-1:0] c10_offset_res,
    input wire [ `LMF_RES_W-1:0] c10_wrap_res,       // 2^(b*l) mod 127
    input wire [            4:0] c10_shift,          // b * (l - 1 - j)
    input wire [            4:0] c10_b,
    input wire [`LMF_WORD_W-1:0] c11_q,
    input wire [ `LMF_RES_W-1:0] c11_q_res,
    input wire [            2:0] c11_rotate_low,     // shift mod 7
    input wire [            2:0] c11_rotate_high,    // (shift + b) mod 7
    input wire [`LMF_WORD_W-1:0] c11_half_base,      // B/2
    input wire [ `LMF_RES_W-1:0] c11_half_base_res,
    input wire                   c11_decomp,
    input wire [`LMF_WORD_W-1:0] c12_q,
    input wire                   c12_decomp,
    input wire [`LMF_WORD_W-1:0] c13_q,
    input wire [`LMF_WORD_W-1:0] c14_q,
    input wire [ `LMF_RES_W-1:0] c15_q_res,
    input wire [            1:0] c15_select,

    output wire                   out_valid,
    output wire [`LMF_LANE_W-1:0] out_word,
    output wire                   out_err
);

  localparam WORD_W = `LMF_WORD_W;
  localparam RES_W = `LMF_RES_W;
  localparam HALF_W = WORD_W / 2;
  localparam LATENCY = 16;
  localparam Y_W = 2 * WORD_W + 1;  // x * IMM + floor(q/2)
  localparam MU_W = 44;
  localparam P_W = 2 * WORD_W + HALF_W;  // y times one 16-bit piece of MU
  localparam FULL_W = 2 * WORD_W + MU_W + 4;
  localparam REM_W = WORD_W + 1;
  localparam K_W = 13;

  // OUTPUT SELECT, the reduced quotient for any other code
  localparam [1:0] OUT_REM = 2'd1;
  localparam [1:0] OUT_DIGIT = 2'd2;

  // VALID, POISON AND ERROR CHAINS
  reg  [LATENCY:1] valid_reg;
  reg  [LATENCY:1] poison_reg;
  reg  [LATENCY:1] err_reg;
  wire [LATENCY:1] err_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-1:1], in_valid};
    end
  end

  always @(posedge clk) begin
    poison_reg <= {poison_reg[LATENCY-1:1], in_word[`LMF_LANE_W-1]};
    err_reg    <= err_next;
  end

  // STAGE 1: INPUT
  reg [WORD_W-1:0] x_reg;
  reg [ RES_W-1:0] x_res_reg;

  always @(posedge clk) begin
    x_reg     <= in_word[WORD_W-1:0];
    x_res_reg <= in_word[WORD_W+:RES_W];
  end

  // STAGE 2: x * IMM PIECES, OPERAND CHECK
  wire [RES_W-1:0] x_check_res;
  wire [RES_W-1:0] xi_res;
  reg [WORD_W-1:0] xi_part_reg[0:3];
  reg [RES_W-1:0] xi_res_reg;
  integer xi_piece;

  lmf_res127 #(
      .WIDTH(WORD_W)
  ) u_x_res (
      .value  (x_reg),
      .residue(x_check_res)
  );

  lmf_res127 #(
      .WIDTH(2 * RES_W)
  ) u_xi_res (
      .value  ({{RES_W{1'b0}}, x_res_reg} * {{RES_W{1'b0}}, c1_imm_res}),
      .residue(xi_res)
  );

  always @(posedge clk) begin
    for (xi_piece = 0; xi_piece < 4; xi_piece = xi_piece + 1) begin
      xi_part_reg[xi_piece] <= {{HALF_W{1'b0}}, x_reg[(xi_piece/2)*HALF_W+:HALF_W]}
          * {{HALF_W{1'b0}}, c1_imm[(xi_piece%2)*HALF_W+:HALF_W]};
    end
    xi_res_reg <= xi_res;
  end

  assign err_next[1] = 1'b0;
  assign err_next[2] = err_reg[1] || (x_check_res != x_res_reg);

  // STAGE 3: y = x * IMM + floor(q/2)
  wire [RES_W-1:0] y_res;
  reg  [  Y_W-1:0] y_reg;
  reg  [RES_W-1:0] y_res_reg[3:10];

  lmf_res127 #(
      .WIDTH(RES_W + 1)
  ) u_y_res (
      .value  ({1'b0, xi_res_reg} + {1'b0, c2_half_res}),
      .residue(y_res)
  );

  always @(posedge clk) begin
    y_reg <= {{(Y_W - WORD_W) {1'b0}}, xi_part_reg[0]}
        + {{(Y_W - 3 * HALF_W) {1'b0}}, xi_part_reg[1], {HALF_W{1'b0}}}
        + {{(Y_W - 3 * HALF_W) {1'b0}}, xi_part_reg[2], {HALF_W{1'b0}}}
        + {{(Y_W - 2 * WORD_W) {1'b0}}, xi_part_reg[3], {WORD_W{1'b0}}}
        + {{(Y_W - WORD_W) {1'b0}}, c2_half};
    y_res_reg[3] <= y_res;
  end

  assign err_next[3] = err_reg[2];

  // STAGE 4: y * MU PIECES
  wire [3*HALF_W-1:0] mu_padded;
  reg  [WORD_W-1:0] ymu_part_reg[0:11];
  reg  [ REM_W-1:0] y_low_reg   [4:7];
  integer y_piece;
  integer mu_piece;

  assign mu_padded = {{(3 * HALF_W - MU_W) {1'b0}}, c3_mu};

  always @(posedge clk) begin
    for (y_piece = 0; y_piece < 4; y_piece = y_piece + 1) begin
      for (mu_piece = 0; mu_piece < 3; mu_piece = mu_piece + 1) begin
        ymu_part_reg[y_piece*3+mu_piece] <= {{HALF_W{1'b0}}, y_reg[y_piece*HALF_W+:HALF_W]}
            * {{HALF_W{1'b0}}, mu_padded[mu_piece*HALF_W+:HALF_W]};
      end
    end
    y_low_reg[4] <= y_reg[REM_W-1:0];
  end

  // y is below 2^64 for every x below q, and a larger y cannot give a 32-bit quotient.
  assign err_next[4] = err_reg[3] || y_reg[Y_W-1];

  // STAGE 5: ROW SUMS
  reg [P_W-1:0] row_sum_reg[0:2];
  integer mu_row;

  always @(posedge clk) begin
    for (mu_row = 0; mu_row < 3; mu_row = mu_row + 1) begin
      row_sum_reg[mu_row] <= {{(P_W - WORD_W) {1'b0}}, ymu_part_reg[mu_row]}
          + {{(P_W - WORD_W - HALF_W) {1'b0}}, ymu_part_reg[3+mu_row], {HALF_W{1'b0}}}
          + {{(P_W - 2 * WORD_W) {1'b0}}, ymu_part_reg[6+mu_row], {WORD_W{1'b0}}}
          + {ymu_part_reg[9+mu_row], {(P_W - WORD_W) {1'b0}}};
    end
    y_low_reg[5] <= y_low_reg[4];
  end

  assign err_next[5] = err_reg[4];

  // STAGE 6: QUOTIENT ESTIMATE floor(y * MU / 2^64)
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FULL_W-1:0] full_product;  // the low 64 bits are the discarded fraction
  /* verilator lint_on UNUSEDSIGNAL */
  reg [WORD_W-1:0] quot_estimate_reg[6:8];

  assign full_product = {{(FULL_W - P_W) {1'b0}}, row_sum_reg[0]}
      + {{(FULL_W - P_W - HALF_W) {1'b0}}, row_sum_reg[1], {HALF_W{1'b0}}}
      + {{(FULL_W - P_W - WORD_W) {1'b0}}, row_sum_reg[2], {WORD_W{1'b0}}};

  always @(posedge clk) begin
    quot_estimate_reg[6] <= full_product[2*WORD_W+:WORD_W];
    y_low_reg[6] <= y_low_reg[5];
  end

  assign err_next[6] = err_reg[5] || (|full_product[FULL_W-1:3*WORD_W]);

  // STAGE 7: quot * q PIECES
  reg [WORD_W-1:0] qq_part_reg[0:3];
  integer qq_piece;

  always @(posedge clk) begin
    for (qq_piece = 0; qq_piece < 4; qq_piece = qq_piece + 1) begin
      qq_part_reg[qq_piece] <= {{HALF_W{1'b0}}, quot_estimate_reg[6][(qq_piece/2)*HALF_W+:HALF_W]}
          * {{HALF_W{1'b0}}, c6_q[(qq_piece%2)*HALF_W+:HALF_W]};
    end
    quot_estimate_reg[7] <= quot_estimate_reg[6];
    y_low_reg[7] <= y_low_reg[6];
  end

  assign err_next[7] = err_reg[6];

  // STAGE 8: REMAINDER ESTIMATE, IN [0, 2q)
  // Only the low 33 bits of y - quot * q are formed, which is exact for a value below 2^33.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*WORD_W-1:0] qq_product;  // bits above 2^33 cancel in the remainder
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [   REM_W-1:0] rem_estimate_reg;

  assign qq_product = {{WORD_W{1'b0}}, qq_part_reg[0]}
      + {{HALF_W{1'b0}}, qq_part_reg[1], {HALF_W{1'b0}}}
      + {{HALF_W{1'b0}}, qq_part_reg[2], {HALF_W{1'b0}}}
      + {qq_part_reg[3], {WORD_W{1'b0}}};

  always @(posedge clk) begin
    rem_estimate_reg <= y_low_reg[7] - qq_product[REM_W-1:0];
    quot_estimate_reg[8] <= quot_estimate_reg[7];
  end

  assign err_next[8] = err_reg[7];

  // STAGE 9: ONE CORRECTION STEP
  wire [   REM_W:0] rem_minus_q;
  wire              rem_over;
  reg  [WORD_W-1:0] quot_reg    [9:11];
  reg  [ REM_W-1:0] rem_reg;

  assign rem_minus_q = {1'b0, rem_estimate_reg} - {2'b00, c8_q};
  assign rem_over = !rem_minus_q[REM_W];

  always @(posedge clk) begin
    rem_reg <= (rem_over ? rem_minus_q[REM_W-1:0] : rem_estimate_reg);
    quot_reg[9] <= quot_estimate_reg[8] + {{(WORD_W - 1) {1'b0}}, rem_over};
  end

  assign err_next[9] = err_reg[8] || (rem_over && (&quot_estimate_reg[8]));

  // STAGE 10: RESIDUES, SECOND REDUCTION PIECES, DIGIT WINDOW
  wire [  RES_W-1:0] quot_res;
  wire [  RES_W-1:0] rem_res;
  wire [   WORD_W:0] window_sum;
  wire [ WORD_W-1:0] window_mask;
  reg  [  RES_W-1:0] quot_res_reg[10:15];
  reg  [  RES_W-1:0] rem_res_reg [10:15];
  reg  [ WORD_W-1:0] rem_out_reg [10:15];
  reg  [HALF_W+11:0] qm_part_reg [  0:1];
  reg  [ WORD_W-1:0] window_reg;
  reg                wrapped_reg;

  lmf_res127 #(
      .WIDTH(WORD_W)
  ) u_quot_res (
      .value  (quot_reg[9]),
      .residue(quot_res)
  );

  lmf_res127 #(
      .WIDTH(REM_W)
  ) u_rem_res (
      .value  (rem_reg),
      .residue(rem_res)
  );

  // w = (v + H) mod 2^(b*l), with the bit carried out of the window kept for the residue.
  assign window_sum  = {1'b0, quot_reg[9]} + {1'b0, c9_offset};
  assign window_mask = ~({WORD_W{1'b1}} << c9_window_bits);

  always @(posedge clk) begin
    quot_res_reg[10] <= quot_res;
    rem_res_reg[10] <= rem_res;
    rem_out_reg[10] <= rem_reg[WORD_W-1:0];
    qm_part_reg[0] <= {12'd0, quot_reg[9][HALF_W-1:0]} * {{HALF_W{1'b0}}, c9_m};
    qm_part_reg[1] <= {12'd0, quot_reg[9][WORD_W-1:HALF_W]} * {{HALF_W{1'b0}}, c9_m};
    window_reg <= window_sum[WORD_W-1:0] & window_mask;
    wrapped_reg <= |(window_sum >> c9_window_bits);
    quot_reg[10] <= quot_reg[9];
  end

  // The remainder is range-checked apart from the correction select that produced it.
  assign err_next[10] = err_reg[9] || (rem_reg >= {1'b0, c9_q});

  // STAGE 11: QUOTIENT IDENTITY, k, DIGIT SPLIT
  // res(x) * res(IMM) + res(floor(q/2)) = res(quot) * res(q) + res(rem), all mod 127.
  wire [RES_W-1:0] identity_res;
  wire [RES_W-1:0] window_predicted;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORD_W+K_W-1:0] qm_sum;  // the low word is the discarded fraction
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WORD_W-1:0] digit_mask;
  reg [K_W-1:0] k_reg;
  reg [WORD_W-1:0] digit_reg;
  reg [WORD_W-1:0] high_reg;
  reg [WORD_W-1:0] low_reg;
  reg [RES_W-1:0] window_predicted_reg;

  lmf_res127 #(
      .WIDTH(2 * RES_W + 1)
  ) u_identity (
      .value  ({1'b0, {{RES_W{1'b0}}, quot_res_reg[10]} * {{RES_W{1'b0}}, c10_q_res}}
               + {{(RES_W + 1) {1'b0}}, rem_res_reg[10]}),
      .residue(identity_res)
  );

  lmf_res127 #(
      .WIDTH(RES_W + 2)
  ) u_window_predicted (
      .value  ({2'b00, quot_res_reg[10]} + {2'b00, c10_offset_res}
               + (wrapped_reg ? {2'b00, ~c10_wrap_res} : {(RES_W + 2) {1'b0}})),
      .residue(window_predicted)
  );

  assign qm_sum = {{(HALF_W + 1) {1'b0}}, qm_part_reg[0]} + {1'b0, qm_part_reg[1], {HALF_W{1'b0}}};
  // qm_sum is below 2^44, so k fits K_W bits with one to spare for the correction step.
  assign digit_mask = ~({WORD_W{1'b1}} << c10_b);

  always @(posedge clk) begin
    k_reg <= qm_sum[WORD_W+:K_W];
    digit_reg <= ((window_reg >> c10_shift) & digit_mask);
    high_reg <= window_reg >> (c10_shift + c10_b);
    low_reg <= window_reg & ~({WORD_W{1'b1}} << c10_shift);
    window_predicted_reg <= window_predicted;
    quot_reg[11] <= quot_reg[10];
  end

  assign err_next[11] = err_reg[10] || (identity_res != y_res_reg[10]);

  // STAGE 12: k * q PIECES, DIGIT CHECK, SIGNED DIGIT MOD q
  // res(w) = res(high) * 2^(s+b) + res(digit) * 2^s + res(low), and 2^7 = 1 (mod 127), so the
  // powers of two are rotations of the 7-bit residues.
  wire [ RES_W-1:0] digit_res;
  wire [ RES_W-1:0] high_res;
  wire [ RES_W-1:0] low_res;
  wire [ RES_W-1:0] split_res;
  wire [ RES_W-1:0] stored_pred;
  wire              negative;
  wire [WORD_W-1:0] stored_next;
  reg  [WORD_W-1:0] kq_part_reg     [  0:1];
  reg  [WORD_W-1:0] stored_reg;
  reg  [ RES_W-1:0] stored_pred_reg;
  reg  [   K_W-1:0] k_late_reg      [12:13];
  reg  [WORD_W-1:0] quot_late_reg;

  function automatic [RES_W-1:0] rotate;
    input [RES_W-1:0] value;
    input [2:0] amount;
    begin
      rotate = (value << amount) | (value >> (3'd7 - amount));
    end
  endfunction

  lmf_res127 #(
      .WIDTH(WORD_W)
  ) u_digit_res (
      .value  (digit_reg),
      .residue(digit_res)
  );

  lmf_res127 #(
      .WIDTH(WORD_W)
  ) u_high_res (
      .value  (high_reg),
      .residue(high_res)
  );

  lmf_res127 #(
      .WIDTH(WORD_W)
  ) u_low_res (
      .value  (low_reg),
      .residue(low_res)
  );

  lmf_res127 #(
      .WIDTH(RES_W + 2)
  ) u_split (
      .value({2'b00, rotate(
          high_res, c11_rotate_high
      )} + {2'b00, rotate(
          digit_res, c11_rotate_low
      )} + {2'b00, low_res}),
      .residue(split_res)
  );

  // A digit field below B/2 stands for the negative digit field - B/2, stored as q plus it.
  assign negative = (digit_reg < c11_half_base);
  assign stored_next = digit_reg - c11_half_base + (negative ? c11_q : {WORD_W{1'b0}});

  lmf_res127 #(
      .WIDTH(RES_W + 2)
  ) u_stored_pred (
      .value  ({2'b00, digit_res} + {2'b00, ~c11_half_base_res}
               + (negative ? {2'b00, c11_q_res} : {(RES_W + 2) {1'b0}})),
      .residue(stored_pred)
  );

  always @(posedge clk) begin
    kq_part_reg[0] <= {{(HALF_W + 3) {1'b0}}, k_reg} * {{HALF_W{1'b0}}, c11_q[HALF_W-1:0]};
    kq_part_reg[1] <= {{(HALF_W + 3) {1'b0}}, k_reg} * {{HALF_W{1'b0}}, c11_q[WORD_W-1:HALF_W]};
    stored_reg <= stored_next;
    stored_pred_reg <= stored_pred;
    k_late_reg[12] <= k_reg;
    quot_late_reg <= quot_reg[11];
  end

  assign err_next[12] = err_reg[11] || (c11_decomp && (split_res != window_predicted_reg));

  // STAGE 13: SECOND REMAINDER ESTIMATE, IN [0, 2q)
  wire [RES_W-1:0] stored_res;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*WORD_W-1:0] kq_product;  // bits above 2^33 cancel in the remainder
  /* verilator lint_on UNUSEDSIGNAL */
  reg [REM_W-1:0] reduced_estimate_reg;
  reg [WORD_W-1:0] stored_out_reg[13:15];
  reg [RES_W-1:0] stored_res_reg[13:15];

  lmf_res127 #(
      .WIDTH(WORD_W)
  ) u_stored_res (
      .value  (stored_reg),
      .residue(stored_res)
  );

  assign kq_product = {{WORD_W{1'b0}}, kq_part_reg[0]}
      + {{HALF_W{1'b0}}, kq_part_reg[1], {HALF_W{1'b0}}};

  always @(posedge clk) begin
    reduced_estimate_reg <= {1'b0, quot_late_reg} - kq_product[REM_W-1:0];
    k_late_reg[13] <= k_late_reg[12];
    stored_out_reg[13] <= stored_reg;
    stored_res_reg[13] <= stored_pred_reg;
  end

  assign err_next[13] = err_reg[12]
      || (c12_decomp && ((stored_res != stored_pred_reg) || (stored_reg >= c12_q)));

  // STAGE 14: ONE CORRECTION STEP
  wire [  REM_W:0] reduced_minus_q;
  wire             reduced_over;
  reg  [REM_W-1:0] reduced_reg;
  reg  [  K_W-1:0] k_final_reg;

  assign reduced_minus_q = {1'b0, reduced_estimate_reg} - {2'b00, c13_q};
  assign reduced_over = !reduced_minus_q[REM_W];

  always @(posedge clk) begin
    reduced_reg <= (reduced_over ? reduced_minus_q[REM_W-1:0] : reduced_estimate_reg);
    k_final_reg <= k_late_reg[13] + {{(K_W - 1) {1'b0}}, reduced_over};
  end

  assign err_next[14] = err_reg[13];

  // STAGE 15: RESIDUES OF THE REDUCED QUOTIENT
  wire [ RES_W-1:0] reduced_res;
  wire [ RES_W-1:0] k_final_res;
  reg  [WORD_W-1:0] reduced_out_reg;
  reg  [ RES_W-1:0] reduced_res_reg;
  reg  [ RES_W-1:0] k_final_res_reg;

  lmf_res127 #(
      .WIDTH(REM_W)
  ) u_reduced_res (
      .value  (reduced_reg),
      .residue(reduced_res)
  );

  lmf_res127 #(
      .WIDTH(K_W)
  ) u_k_final_res (
      .value  (k_final_reg),
      .residue(k_final_res)
  );

  always @(posedge clk) begin
    reduced_out_reg <= reduced_reg[WORD_W-1:0];
    reduced_res_reg <= reduced_res;
    k_final_res_reg <= k_final_res;
  end

  assign err_next[15] = err_reg[14] || (reduced_reg >= {1'b0, c14_q});

  // STAGE 16: SECOND IDENTITY, OUTPUT SELECT
  // res(quot) = res(k) * res(q) + res(quot mod q), all mod 127.
  wire [ RES_W-1:0] second_res;
  reg  [WORD_W-1:0] out_data_reg;
  reg  [ RES_W-1:0] out_res_reg;

  lmf_res127 #(
      .WIDTH(2 * RES_W + 1)
  ) u_second (
      .value  ({1'b0, {{RES_W{1'b0}}, k_final_res_reg} * {{RES_W{1'b0}}, c15_q_res}}
               + {{(RES_W + 1) {1'b0}}, reduced_res_reg}),
      .residue(second_res)
  );

  always @(posedge clk) begin
    case (c15_select)
      OUT_REM: begin
        out_data_reg <= rem_out_reg[15];
        out_res_reg  <= rem_res_reg[15];
      end
      OUT_DIGIT: begin
        out_data_reg <= stored_out_reg[15];
        out_res_reg  <= stored_res_reg[15];
      end
      default: begin
        out_data_reg <= reduced_out_reg;
        out_res_reg  <= reduced_res_reg;
      end
    endcase
  end

  assign err_next[16] = err_reg[15] || (second_res != quot_res_reg[15]);

  // DELAY LINES
  integer stage;

  always @(posedge clk) begin
    for (stage = 4; stage <= 10; stage = stage + 1) begin
      y_res_reg[stage] <= y_res_reg[stage-1];
    end
    for (stage = 11; stage <= 15; stage = stage + 1) begin
      quot_res_reg[stage] <= quot_res_reg[stage-1];
      rem_res_reg[stage]  <= rem_res_reg[stage-1];
      rem_out_reg[stage]  <= rem_out_reg[stage-1];
    end
    for (stage = 14; stage <= 15; stage = stage + 1) begin
      stored_out_reg[stage] <= stored_out_reg[stage-1];
      stored_res_reg[stage] <= stored_res_reg[stage-1];
    end
  end

  assign out_valid = valid_reg[LATENCY];
  assign out_word  = {poison_reg[LATENCY], out_res_reg, out_data_reg};
  assign out_err   = out_valid && err_reg[LATENCY];

endmodule
