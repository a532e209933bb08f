// LAYOUT
// The includer defines UPSET_TARGET as the path of the lane and UPSET_META_WIDTH as its META_WIDTH,
// and includes this file once per lane inside a named block.
localparam UPSET_A = 0;
localparam UPSET_A_RES = UPSET_A + 32;
localparam UPSET_B = UPSET_A_RES + 7;
localparam UPSET_B_RES = UPSET_B + 32;
localparam UPSET_Q = UPSET_B_RES + 7;
localparam UPSET_Q_RES = UPSET_Q + 8 * 32;
localparam UPSET_QINV = UPSET_Q_RES + 8 * 7;
localparam UPSET_AB_PART = UPSET_QINV + 3 * 32;
localparam UPSET_RES_AB = UPSET_AB_PART + 4 * 32;
localparam UPSET_T = UPSET_RES_AB + 5 * 7;
localparam UPSET_M_LOW = UPSET_T + 3 * 64;
localparam UPSET_M_CROSS = UPSET_M_LOW + 32;
localparam UPSET_M = UPSET_M_CROSS + 2 * 16;
localparam UPSET_MQ_PART = UPSET_M + 32;
localparam UPSET_PARTIAL = UPSET_MQ_PART + 4 * 32;
localparam UPSET_RES_MQ = UPSET_PARTIAL + 65;
localparam UPSET_U = UPSET_RES_MQ + 7;
localparam UPSET_RES_SUM = UPSET_U + 33;
localparam UPSET_SELECT = UPSET_RES_SUM + 7;
localparam UPSET_RESULT = UPSET_SELECT + 1;
localparam UPSET_PRED = UPSET_RESULT + 33;
localparam UPSET_P = UPSET_PRED + 7;
localparam UPSET_P_RES = UPSET_P + 32;
localparam UPSET_ERR = UPSET_P_RES + 7;
localparam UPSET_META = UPSET_ERR + 8;
localparam UPSET_PARITY = UPSET_META + 9 * `UPSET_META_WIDTH;
localparam UPSET_VALID = UPSET_PARITY + 9;
localparam UPSET_SHADOW = UPSET_VALID + 9;
localparam UPSET_POINTS = UPSET_SHADOW + 9;

// Pipeline stage whose valid bit marks a live word in the register that holds this point. The
// select net feeds the stage 8 registers.
function automatic integer upset_stage(input integer point);
  integer offset;
  begin
    if (point < UPSET_Q) upset_stage = 1;
    else if (point < UPSET_Q_RES) upset_stage = 1 + (point - UPSET_Q) / 32;
    else if (point < UPSET_QINV) upset_stage = 1 + (point - UPSET_Q_RES) / 7;
    else if (point < UPSET_AB_PART) upset_stage = 1 + (point - UPSET_QINV) / 32;
    else if (point < UPSET_RES_AB) upset_stage = 2;
    else if (point < UPSET_T) upset_stage = 2 + (point - UPSET_RES_AB) / 7;
    else if (point < UPSET_M_LOW) upset_stage = 3 + (point - UPSET_T) / 64;
    else if (point < UPSET_M) upset_stage = 4;
    else if (point < UPSET_MQ_PART) upset_stage = 5;
    else if (point < UPSET_PARTIAL) upset_stage = (point - UPSET_MQ_PART < 64) ? 5 : 6;
    else if (point < UPSET_U) upset_stage = 6;
    else if (point < UPSET_SELECT) upset_stage = 7;
    else if (point < UPSET_P) upset_stage = 8;
    else if (point < UPSET_ERR) upset_stage = 9;
    else if (point < UPSET_META) upset_stage = 2 + point - UPSET_ERR;
    else if (point < UPSET_PARITY) upset_stage = 1 + (point - UPSET_META) / `UPSET_META_WIDTH;
    else begin
      offset = (point - UPSET_PARITY) % 9;
      upset_stage = 1 + offset;
    end
  end
endfunction

function automatic reg upset_live(input integer stage);
  upset_live = (stage == 0) ? `UPSET_TARGET.in_valid : `UPSET_TARGET.valid_reg[stage];
endfunction

reg upset_forced;  // a procedural force may not take an automatic variable

// The bound checker stops comparing until the pipeline has run clean again. A build that binds no
// lane checkers defines LMF_UPSET_NO_CHECKERS, because Verilator resolves these names even in a
// generate loop of no iterations.
task automatic upset_note;
`ifdef LMF_SVA
`ifndef LMF_UPSET_NO_CHECKERS
  `UPSET_TARGET.u_lmf_modmul_lane_chk.upsets = `UPSET_TARGET.u_lmf_modmul_lane_chk.upsets + 1;
`endif
`endif
endtask

// UPSET
// A register point is flipped just after a rising edge, as an upset of the stored bit. The select
// net is forced to its complement for the one rising edge that samples it. Called after a falling
// edge. With wait_live set, the upset waits for a live word in the point's stage.
task automatic upset(input integer point, input reg wait_live);
  integer stage;
  integer offset;
  integer bit_index;
  begin
    stage = upset_stage(point);
    if (point == UPSET_SELECT) begin
      #1;
      while (wait_live && !upset_live(stage - 1)) begin
        @(negedge `UPSET_TARGET.clk);
        #1;
      end
      upset_forced = !`UPSET_TARGET.select;
      force `UPSET_TARGET.select = upset_forced;
      upset_note();
      @(posedge `UPSET_TARGET.clk);
      #1;
      release `UPSET_TARGET.select;
    end else begin
      @(posedge `UPSET_TARGET.clk);
      #1;
      while (wait_live && !upset_live(stage)) begin
        @(posedge `UPSET_TARGET.clk);
        #1;
      end
      upset_note();
      if (point < UPSET_A_RES) begin
        bit_index = point - UPSET_A;
        `UPSET_TARGET.a_reg[bit_index] = !`UPSET_TARGET.a_reg[bit_index];
      end else if (point < UPSET_B) begin
        bit_index = point - UPSET_A_RES;
        `UPSET_TARGET.a_res_reg[bit_index] = !`UPSET_TARGET.a_res_reg[bit_index];
      end else if (point < UPSET_B_RES) begin
        bit_index = point - UPSET_B;
        `UPSET_TARGET.b_reg[bit_index] = !`UPSET_TARGET.b_reg[bit_index];
      end else if (point < UPSET_Q) begin
        bit_index = point - UPSET_B_RES;
        `UPSET_TARGET.b_res_reg[bit_index] = !`UPSET_TARGET.b_res_reg[bit_index];
      end else if (point < UPSET_Q_RES) begin
        bit_index = (point - UPSET_Q) % 32;
        `UPSET_TARGET.q_reg[stage][bit_index] = !`UPSET_TARGET.q_reg[stage][bit_index];
      end else if (point < UPSET_QINV) begin
        bit_index = (point - UPSET_Q_RES) % 7;
        `UPSET_TARGET.q_res_reg[stage][bit_index] = !`UPSET_TARGET.q_res_reg[stage][bit_index];
      end else if (point < UPSET_AB_PART) begin
        bit_index = (point - UPSET_QINV) % 32;
        `UPSET_TARGET.qinv_reg[stage][bit_index] = !`UPSET_TARGET.qinv_reg[stage][bit_index];
      end else if (point < UPSET_RES_AB) begin
        offset = (point - UPSET_AB_PART) / 32;
        bit_index = (point - UPSET_AB_PART) % 32;
        `UPSET_TARGET.ab_part_reg[offset][bit_index] = !`UPSET_TARGET.ab_part_reg[offset][bit_index];
      end else if (point < UPSET_T) begin
        bit_index = (point - UPSET_RES_AB) % 7;
        `UPSET_TARGET.res_ab_reg[stage][bit_index] = !`UPSET_TARGET.res_ab_reg[stage][bit_index];
      end else if (point < UPSET_M_LOW) begin
        bit_index = (point - UPSET_T) % 64;
        `UPSET_TARGET.t_reg[stage][bit_index] = !`UPSET_TARGET.t_reg[stage][bit_index];
      end else if (point < UPSET_M_CROSS) begin
        bit_index = point - UPSET_M_LOW;
        `UPSET_TARGET.m_low_reg[bit_index] = !`UPSET_TARGET.m_low_reg[bit_index];
      end else if (point < UPSET_M) begin
        offset = (point - UPSET_M_CROSS) / 16;
        bit_index = (point - UPSET_M_CROSS) % 16;
        `UPSET_TARGET.m_cross_reg[offset][bit_index] = !`UPSET_TARGET.m_cross_reg[offset][bit_index];
      end else if (point < UPSET_MQ_PART) begin
        bit_index = point - UPSET_M;
        `UPSET_TARGET.m_reg[bit_index] = !`UPSET_TARGET.m_reg[bit_index];
      end else if (point < UPSET_PARTIAL) begin
        offset = (point - UPSET_MQ_PART) / 32;
        bit_index = (point - UPSET_MQ_PART) % 32;
        `UPSET_TARGET.mq_part_reg[offset][bit_index] = !`UPSET_TARGET.mq_part_reg[offset][bit_index];
      end else if (point < UPSET_RES_MQ) begin
        bit_index = point - UPSET_PARTIAL;
        `UPSET_TARGET.partial_sum_reg[bit_index] = !`UPSET_TARGET.partial_sum_reg[bit_index];
      end else if (point < UPSET_U) begin
        bit_index = point - UPSET_RES_MQ;
        `UPSET_TARGET.res_mq_reg[bit_index] = !`UPSET_TARGET.res_mq_reg[bit_index];
      end else if (point < UPSET_RES_SUM) begin
        bit_index = point - UPSET_U;
        `UPSET_TARGET.u_reg[bit_index] = !`UPSET_TARGET.u_reg[bit_index];
      end else if (point < UPSET_SELECT) begin
        bit_index = point - UPSET_RES_SUM;
        `UPSET_TARGET.res_sum_reg[bit_index] = !`UPSET_TARGET.res_sum_reg[bit_index];
      end else if (point < UPSET_PRED) begin
        bit_index = point - UPSET_RESULT;
        `UPSET_TARGET.result_reg[bit_index] = !`UPSET_TARGET.result_reg[bit_index];
      end else if (point < UPSET_P) begin
        bit_index = point - UPSET_PRED;
        `UPSET_TARGET.pred_res_reg[bit_index] = !`UPSET_TARGET.pred_res_reg[bit_index];
      end else if (point < UPSET_P_RES) begin
        bit_index = point - UPSET_P;
        `UPSET_TARGET.p_reg[bit_index] = !`UPSET_TARGET.p_reg[bit_index];
      end else if (point < UPSET_ERR) begin
        bit_index = point - UPSET_P_RES;
        `UPSET_TARGET.p_res_reg[bit_index] = !`UPSET_TARGET.p_res_reg[bit_index];
      end else if (point < UPSET_META) begin
        `UPSET_TARGET.err_reg[stage] = !`UPSET_TARGET.err_reg[stage];
      end else if (point < UPSET_PARITY) begin
        bit_index = (point - UPSET_META) % `UPSET_META_WIDTH;
        `UPSET_TARGET.meta_reg[stage][bit_index] = !`UPSET_TARGET.meta_reg[stage][bit_index];
      end else if (point < UPSET_VALID) begin
        `UPSET_TARGET.parity_reg[stage] = !`UPSET_TARGET.parity_reg[stage];
      end else if (point < UPSET_SHADOW) begin
        `UPSET_TARGET.valid_reg[stage] = !`UPSET_TARGET.valid_reg[stage];
      end else begin
        `UPSET_TARGET.shadow_reg[stage] = !`UPSET_TARGET.shadow_reg[stage];
      end
    end
  end
endtask

// QINV UPSET OUTCOME
function automatic reg upset_is_qinv(input integer point);
  upset_is_qinv = point >= UPSET_QINV && point < UPSET_AB_PART;
endfunction

// Called right after upset() on a qinv_reg point. Only the m products read qinv, so the upset left
// the word unchanged when m_reg, two stages after the word reaches stage 3, equals T times the
// unflipped qinv modulo 2^32. Every sample is taken #1 after a rising edge, which is the falling
// edge of the harness clock, because a bare #1 after no edge would race the next rising edge.
task automatic upset_qinv_kept(input integer point, output reg kept, output reg [31:0] t_low,
                               output reg [31:0] m_seen, output reg [31:0] expected);
  integer stage;
  reg [31:0] original;
  begin
    kept = 0;
    t_low = 0;
    m_seen = 0;
    expected = 0;
    if (upset_is_qinv(point)) begin
      stage = upset_stage(point);
      original = `UPSET_TARGET.qinv_reg[stage] ^ (32'd1 << ((point - UPSET_QINV) % 32));
      repeat (3 - stage) begin
        @(posedge `UPSET_TARGET.clk);
        #1;
      end
      t_low = `UPSET_TARGET.t_reg[3][31:0];
      expected = t_low * original;
      repeat (2) begin
        @(posedge `UPSET_TARGET.clk);
        #1;
      end
      m_seen = `UPSET_TARGET.m_reg;
      kept = `UPSET_TARGET.valid_reg[5] && m_seen == expected;
    end
  end
endtask
