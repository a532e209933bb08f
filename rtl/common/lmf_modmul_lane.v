// Pipelined Montgomery multiplier lane (R = 2^32) with mod-127 residue checks.
`include "lmf_defs.vh"

module lmf_modmul_lane #(
    parameter META_WIDTH = 8
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   in_valid,
    input  wire [`LMF_WORD_W-1:0] in_a,
    input  wire [ `LMF_RES_W-1:0] in_a_res,
    input  wire [`LMF_WORD_W-1:0] in_b,
    input  wire [ `LMF_RES_W-1:0] in_b_res,
    input  wire [`LMF_WORD_W-1:0] in_q,
    input  wire [`LMF_WORD_W-1:0] in_qinv,
    input  wire [ META_WIDTH-1:0] in_meta,
    output wire                   out_valid,
    output wire [`LMF_WORD_W-1:0] out_p,
    output wire [ `LMF_RES_W-1:0] out_p_res,
    output wire [ META_WIDTH-1:0] out_meta,
    output wire                   out_err
);

  // WIDTHS AND STAGES
  localparam WORD_WIDTH = `LMF_WORD_W;
  localparam HALF_WIDTH = WORD_WIDTH / 2;
  localparam RES_WIDTH = `LMF_RES_W;
  localparam RES_PRODUCT_WIDTH = 2 * RES_WIDTH;
  localparam RES_SUM_WIDTH = RES_WIDTH + 1;
  localparam PRODUCT_WIDTH = 2 * WORD_WIDTH;
  localparam SUM_WIDTH = PRODUCT_WIDTH + 1;
  localparam U_WIDTH = SUM_WIDTH - WORD_WIDTH;
  localparam RESULT_WIDTH = WORD_WIDTH + 1;
  localparam PARTS = 4;
  localparam MUL_LATENCY = 9;
  localparam Q_LAST = MUL_LATENCY - 1;
  localparam QINV_LAST = 3;
  localparam T_FIRST = 3;
  localparam T_LAST = 5;
  localparam RES_AB_FIRST = 2;
  localparam RES_AB_LAST = 6;
  localparam ERR_FIRST = 2;
  localparam MQ_LOW_STAGE = 4;
  localparam MQ_STAGE = 5;
  localparam SUBTRACT_STAGE = 7;
  // 2^32 = 16 (mod 127), and 16 times a 7-bit residue is a 4-bit rotation.
  localparam R_ROTATE = WORD_WIDTH % RES_WIDTH;

  // PIPELINE REGISTERS
  reg [WORD_WIDTH-1:0] a_reg;
  reg [RES_WIDTH-1:0] a_res_reg;
  reg [WORD_WIDTH-1:0] b_reg;
  reg [RES_WIDTH-1:0] b_res_reg;
  reg [WORD_WIDTH-1:0] q_reg[1:Q_LAST];
  reg [RES_WIDTH-1:0] q_res_reg[1:Q_LAST];
  reg [WORD_WIDTH-1:0] qinv_reg[1:QINV_LAST];
  reg [WORD_WIDTH-1:0] ab_part_reg[0:PARTS-1];
  reg [RES_WIDTH-1:0] res_ab_reg[RES_AB_FIRST:RES_AB_LAST];
  reg [PRODUCT_WIDTH-1:0] t_reg[T_FIRST:T_LAST];
  reg [WORD_WIDTH-1:0] m_low_reg;
  reg [HALF_WIDTH-1:0] m_cross_reg[0:1];
  reg [WORD_WIDTH-1:0] m_reg;
  reg [WORD_WIDTH-1:0] mq_part_reg[0:PARTS-1];
  reg [SUM_WIDTH-1:0] partial_sum_reg;  // T plus the low-m products of m*q
  reg [RES_WIDTH-1:0] res_mq_reg;
  reg [U_WIDTH-1:0] u_reg;
  reg [RES_WIDTH-1:0] res_sum_reg;
  reg [RESULT_WIDTH-1:0] result_reg;
  reg [RES_WIDTH-1:0] pred_res_reg;
  reg [WORD_WIDTH-1:0] p_reg;
  reg [RES_WIDTH-1:0] p_res_reg;
  reg [MUL_LATENCY:ERR_FIRST] err_reg;
  reg [META_WIDTH-1:0] meta_reg[1:MUL_LATENCY];
  reg [MUL_LATENCY:1] parity_reg;
  reg [MUL_LATENCY:1] valid_reg;
  reg [MUL_LATENCY:1] shadow_reg;  // second copy of the valid chain

  wire [RES_WIDTH-1:0] in_q_res;
  wire [RES_WIDTH-1:0] a_check_res;
  wire [RES_WIDTH-1:0] b_check_res;
  wire operand_mismatch;
  wire [RES_WIDTH-1:0] res_ab_next;
  wire [WORD_WIDTH-1:0] ab_part_next[0:PARTS-1];
  wire [PRODUCT_WIDTH-1:0] t_next;
  wire [WORD_WIDTH-1:0] t_low;
  wire [WORD_WIDTH-1:0] m_low_next;
  wire [HALF_WIDTH-1:0] m_cross_next[0:1];
  wire [WORD_WIDTH-1:0] m_next;
  wire [WORD_WIDTH-1:0] q_mq;
  wire [WORD_WIDTH-1:0] q_mq_low;
  wire [HALF_WIDTH-1:0] m_half[0:1];
  wire [WORD_WIDTH-1:0] mq_part_next[0:PARTS-1];
  wire [RES_WIDTH-1:0] m_res;
  wire [RES_WIDTH-1:0] res_mq_next;
  wire [SUM_WIDTH-1:0] partial_sum_next;
  wire [SUM_WIDTH-1:0] reduction_sum;
  wire low_nonzero;
  wire [RES_WIDTH-1:0] res_sum_next;
  wire [RES_WIDTH-1:0] u_res;
  wire [RES_WIDTH-1:0] u_res_scaled;
  wire identity_mismatch;
  wire [U_WIDTH:0] u_minus_q;
  wire select;
  wire [RESULT_WIDTH-1:0] result_next;
  wire [RES_WIDTH-1:0] u_minus_q_res;
  wire [RES_WIDTH-1:0] pred_res_next;
  wire [RES_WIDTH-1:0] result_res;
  wire [RES_WIDTH-1:0] q_check_res;
  wire result_mismatch;
  wire range_error;
  wire modulus_mismatch;
  wire meta_mismatch;

  integer stage;
  genvar part;

  // PARTIAL PRODUCT PLACEMENT
  function [PRODUCT_WIDTH-1:0] combine_parts;
    input [WORD_WIDTH-1:0] low_low;
    input [WORD_WIDTH-1:0] low_high;
    input [WORD_WIDTH-1:0] high_low;
    input [WORD_WIDTH-1:0] high_high;
    begin
      combine_parts = {{WORD_WIDTH{1'b0}}, low_low}
                    + {{HALF_WIDTH{1'b0}}, low_high, {HALF_WIDTH{1'b0}}}
                    + {{HALF_WIDTH{1'b0}}, high_low, {HALF_WIDTH{1'b0}}}
                    + {high_high, {WORD_WIDTH{1'b0}}};
    end
  endfunction

  // STAGE 0: MODULUS RESIDUE
  // The residue of q is taken from the port, ahead of the first q register, so that an upset
  // anywhere in the q delay line disagrees with it at stage 8.
  lmf_res127 #(
      .WIDTH(WORD_WIDTH)
  ) u_in_q_res (
      .value  (in_q),
      .residue(in_q_res)
  );

  // STAGE 1: OPERAND CHECK, a*b PARTIAL PRODUCTS
  lmf_res127 #(
      .WIDTH(WORD_WIDTH)
  ) u_a_check_res (
      .value  (a_reg),
      .residue(a_check_res)
  );

  lmf_res127 #(
      .WIDTH(WORD_WIDTH)
  ) u_b_check_res (
      .value  (b_reg),
      .residue(b_check_res)
  );

  assign operand_mismatch = (a_check_res != a_res_reg) || (b_check_res != b_res_reg);

  lmf_res127 #(
      .WIDTH(RES_PRODUCT_WIDTH)
  ) u_res_ab (
      .value  ({{RES_WIDTH{1'b0}}, a_res_reg} * {{RES_WIDTH{1'b0}}, b_res_reg}),
      .residue(res_ab_next)
  );

  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_ab_part
      assign ab_part_next[part] = {{HALF_WIDTH{1'b0}}, a_reg[(part/2)*HALF_WIDTH+:HALF_WIDTH]}
                                * {{HALF_WIDTH{1'b0}}, b_reg[(part%2)*HALF_WIDTH+:HALF_WIDTH]};
    end
  endgenerate

  // STAGE 2: T = a*b
  assign t_next = combine_parts(ab_part_reg[0], ab_part_reg[1], ab_part_reg[2], ab_part_reg[3]);

  // STAGE 3: m PARTIAL PRODUCTS
  // Only the low 32 bits of m = T*qinv are needed, so the high-high product is never formed and
  // the cross products keep their low halves.
  assign t_low = t_reg[T_FIRST][WORD_WIDTH-1:0];
  assign m_low_next = {{HALF_WIDTH{1'b0}}, t_low[HALF_WIDTH-1:0]}
                    * {{HALF_WIDTH{1'b0}}, qinv_reg[QINV_LAST][HALF_WIDTH-1:0]};
  assign m_cross_next[0] = t_low[HALF_WIDTH-1:0] * qinv_reg[QINV_LAST][WORD_WIDTH-1:HALF_WIDTH];
  assign m_cross_next[1] = t_low[WORD_WIDTH-1:HALF_WIDTH] * qinv_reg[QINV_LAST][HALF_WIDTH-1:0];

  // STAGE 4: m, m*q PARTIAL PRODUCTS OF THE LOW HALF OF m
  // The low half of m equals the low half of m_low_reg, so its two products with q start a stage
  // ahead of the rest. This leaves three operands for the stage 6 sum.
  assign m_next = m_low_reg + {m_cross_reg[0] + m_cross_reg[1], {HALF_WIDTH{1'b0}}};
  assign q_mq_low = q_reg[MQ_LOW_STAGE];
  assign m_half[0] = m_low_reg[HALF_WIDTH-1:0];

  // STAGE 5: m*q PARTIAL PRODUCTS OF THE HIGH HALF OF m, PARTIAL SUM, RESIDUE OF m*q
  assign q_mq = q_reg[MQ_STAGE];
  assign m_half[1] = m_reg[WORD_WIDTH-1:HALF_WIDTH];

  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_mq_part
      if (part < 2) begin : g_low
        assign mq_part_next[part] = {{HALF_WIDTH{1'b0}}, m_half[0]}
                                  * {{HALF_WIDTH{1'b0}}, q_mq_low[(part%2)*HALF_WIDTH+:HALF_WIDTH]};
      end else begin : g_high
        assign mq_part_next[part] = {{HALF_WIDTH{1'b0}}, m_half[1]}
                                  * {{HALF_WIDTH{1'b0}}, q_mq[(part%2)*HALF_WIDTH+:HALF_WIDTH]};
      end
    end
  endgenerate

  assign partial_sum_next = {1'b0, t_reg[T_LAST]}
                          + {{(SUM_WIDTH - WORD_WIDTH) {1'b0}}, mq_part_reg[0]}
                          + {{(HALF_WIDTH + 1) {1'b0}}, mq_part_reg[1], {HALF_WIDTH{1'b0}}};

  lmf_res127 #(
      .WIDTH(WORD_WIDTH)
  ) u_m_res (
      .value  (m_reg),
      .residue(m_res)
  );

  lmf_res127 #(
      .WIDTH(RES_PRODUCT_WIDTH)
  ) u_res_mq (
      .value  ({{RES_WIDTH{1'b0}}, m_res} * {{RES_WIDTH{1'b0}}, q_res_reg[MQ_STAGE]}),
      .residue(res_mq_next)
  );

  // STAGE 6: U = (T + m*q) / 2^32, LOW HALF CHECK
  assign reduction_sum = partial_sum_reg
                       + {{(HALF_WIDTH + 1) {1'b0}}, mq_part_reg[2], {HALF_WIDTH{1'b0}}}
                       + {1'b0, mq_part_reg[3], {WORD_WIDTH{1'b0}}};
  assign low_nonzero = |reduction_sum[WORD_WIDTH-1:0];

  lmf_res127 #(
      .WIDTH(RES_SUM_WIDTH)
  ) u_res_sum (
      .value  ({1'b0, res_ab_reg[RES_AB_LAST]} + {1'b0, res_mq_reg}),
      .residue(res_sum_next)
  );

  // STAGE 7: RESIDUE IDENTITY, FINAL SUBTRACTION
  lmf_res127 #(
      .WIDTH(U_WIDTH)
  ) u_u_res (
      .value  (u_reg),
      .residue(u_res)
  );

  assign u_res_scaled = {u_res[RES_WIDTH-R_ROTATE-1:0], u_res[RES_WIDTH-1:RES_WIDTH-R_ROTATE]};
  assign identity_mismatch = (u_res_scaled != res_sum_reg);

  assign u_minus_q = {1'b0, u_reg} - {2'b00, q_reg[SUBTRACT_STAGE]};
  assign select = !u_minus_q[U_WIDTH];
  assign result_next = select ? u_minus_q[RESULT_WIDTH-1:0] : u_reg;

  lmf_res127 #(
      .WIDTH(RES_SUM_WIDTH)
  ) u_u_minus_q_res (
      .value  ({1'b0, u_res} + {1'b0, ~q_res_reg[SUBTRACT_STAGE]}),
      .residue(u_minus_q_res)
  );

  assign pred_res_next = select ? u_minus_q_res : u_res;

  // STAGE 8: RESULT CHECKS
  // The range comparator works on the registered result, apart from the select above, so a
  // wrong select that leaves a matching residue (U kept at q + 5) is still caught.
  lmf_res127 #(
      .WIDTH(RESULT_WIDTH)
  ) u_result_res (
      .value  (result_reg),
      .residue(result_res)
  );

  lmf_res127 #(
      .WIDTH(WORD_WIDTH)
  ) u_q_check_res (
      .value  (q_reg[Q_LAST]),
      .residue(q_check_res)
  );

  assign result_mismatch = (result_res != pred_res_reg);
  assign range_error = (result_reg >= {1'b0, q_reg[Q_LAST]});
  assign modulus_mismatch = (q_check_res != q_res_reg[Q_LAST]);

  // DATA REGISTERS
  always @(posedge clk) begin
    a_reg <= in_a;
    a_res_reg <= in_a_res;
    b_reg <= in_b;
    b_res_reg <= in_b_res;
    q_reg[1] <= in_q;
    q_res_reg[1] <= in_q_res;
    qinv_reg[1] <= in_qinv;
    for (stage = 2; stage <= Q_LAST; stage = stage + 1) begin
      q_reg[stage] <= q_reg[stage-1];
      q_res_reg[stage] <= q_res_reg[stage-1];
    end
    for (stage = 2; stage <= QINV_LAST; stage = stage + 1) begin
      qinv_reg[stage] <= qinv_reg[stage-1];
    end

    for (stage = 0; stage < PARTS; stage = stage + 1) begin
      ab_part_reg[stage] <= ab_part_next[stage];
    end
    res_ab_reg[RES_AB_FIRST] <= res_ab_next;
    for (stage = RES_AB_FIRST + 1; stage <= RES_AB_LAST; stage = stage + 1) begin
      res_ab_reg[stage] <= res_ab_reg[stage-1];
    end

    t_reg[T_FIRST] <= t_next;
    for (stage = T_FIRST + 1; stage <= T_LAST; stage = stage + 1) begin
      t_reg[stage] <= t_reg[stage-1];
    end

    m_low_reg <= m_low_next;
    m_cross_reg[0] <= m_cross_next[0];
    m_cross_reg[1] <= m_cross_next[1];
    m_reg <= m_next;

    for (stage = 0; stage < PARTS; stage = stage + 1) begin
      mq_part_reg[stage] <= mq_part_next[stage];
    end
    partial_sum_reg <= partial_sum_next;
    res_mq_reg <= res_mq_next;

    u_reg <= reduction_sum[SUM_WIDTH-1:WORD_WIDTH];
    res_sum_reg <= res_sum_next;

    result_reg <= result_next;
    pred_res_reg <= pred_res_next;

    p_reg <= result_reg[WORD_WIDTH-1:0];
    p_res_reg <= result_res;
  end

  // ERROR CHAIN
  always @(posedge clk) begin
    err_reg[2] <= operand_mismatch;
    err_reg[3] <= err_reg[2];
    err_reg[4] <= err_reg[3];
    err_reg[5] <= err_reg[4];
    err_reg[6] <= err_reg[5];
    err_reg[7] <= (err_reg[6] || low_nonzero);
    err_reg[8] <= (err_reg[7] || identity_mismatch);
    err_reg[9] <= (err_reg[8] || result_mismatch || range_error || modulus_mismatch);
  end

  // META AND PARITY
  always @(posedge clk) begin
    meta_reg[1]   <= in_meta;
    parity_reg[1] <= (^in_meta);
    for (stage = 2; stage <= MUL_LATENCY; stage = stage + 1) begin
      meta_reg[stage]   <= meta_reg[stage-1];
      parity_reg[stage] <= parity_reg[stage-1];
    end
  end

  // VALID CHAINS
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg  <= {MUL_LATENCY{1'b0}};
      shadow_reg <= {MUL_LATENCY{1'b0}};
    end else begin
      valid_reg  <= {valid_reg[MUL_LATENCY-1:1], in_valid};
      shadow_reg <= {shadow_reg[MUL_LATENCY-1:1], in_valid};
    end
  end

  // OUTPUTS
  // Meta parity and the two valid copies are compared after the last register, so an upset in
  // the output stage itself is reported with the word it affects.
  assign meta_mismatch = (^meta_reg[MUL_LATENCY]) ^ parity_reg[MUL_LATENCY];

  assign out_valid = valid_reg[MUL_LATENCY] || shadow_reg[MUL_LATENCY];
  assign out_p = p_reg;
  assign out_p_res = p_res_reg;
  assign out_meta = meta_reg[MUL_LATENCY];
  assign out_err = out_valid && (err_reg[MUL_LATENCY] || meta_mismatch
      || (valid_reg[MUL_LATENCY] ^ shadow_reg[MUL_LATENCY]));

endmodule
