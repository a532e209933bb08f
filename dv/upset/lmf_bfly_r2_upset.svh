// UNITS
// The includer defines UPSET_R2 as the path of an lmf_bfly_r2 built with ADD_STAGES = 2,
// UPSET_R2_META as its META_WIDTH and UPSET_R2_INPUT when it has the input register. Verilator
// 5.052 stops with an internal fault on a task in this block that calls a task of a nested block,
// so the caller reaches the unit blocks directly.
`define UPSET_STAGES 2
`define UPSET_MIDDLE

`define UPSET_TARGET `UPSET_R2.u_add_first
`define UPSET_CHECKER u_lmf_modadd_chk
`ifdef UPSET_R2_INPUT
`define UPSET_META_WIDTH (2 + 64 + `UPSET_R2_META)
`else
`define UPSET_META_WIDTH (1 + 64 + `UPSET_R2_META)
`endif
if (1) begin : g_add_first
`include "lmf_modadd_upset.svh"
end
`undef UPSET_META_WIDTH
`undef UPSET_CHECKER
`undef UPSET_TARGET

`define UPSET_TARGET `UPSET_R2.u_sub_first
`define UPSET_CHECKER u_lmf_modsub_chk
`define UPSET_META_WIDTH 39
if (1) begin : g_sub_first
`include "lmf_modadd_upset.svh"
end
`undef UPSET_META_WIDTH
`undef UPSET_CHECKER
`undef UPSET_TARGET

`define UPSET_TARGET `UPSET_R2.u_mul
`define UPSET_META_WIDTH (73 + `UPSET_R2_META)
if (1) begin : g_mul
`include "lmf_modmul_lane_upset.svh"
end
`undef UPSET_META_WIDTH
`undef UPSET_TARGET

`define UPSET_TARGET `UPSET_R2.u_add_second
`define UPSET_CHECKER u_lmf_modadd_chk
`define UPSET_META_WIDTH `UPSET_R2_META
if (1) begin : g_add_second
`include "lmf_modadd_upset.svh"
end
`undef UPSET_META_WIDTH
`undef UPSET_CHECKER
`undef UPSET_TARGET

`define UPSET_TARGET `UPSET_R2.u_sub_second
`define UPSET_CHECKER u_lmf_modsub_chk
`define UPSET_META_WIDTH 1
if (1) begin : g_sub_second
`include "lmf_modadd_upset.svh"
end
`undef UPSET_META_WIDTH
`undef UPSET_CHECKER
`undef UPSET_TARGET

`undef UPSET_MIDDLE
`undef UPSET_STAGES

// INPUT REGISTER LAYOUT
localparam UPSET_IN_VALID = 0;
localparam UPSET_IN_SHADOW = 1;
localparam UPSET_IN_PARITY = 2;
localparam UPSET_IN_MODE = 3;
localparam UPSET_IN_A = 4;
localparam UPSET_IN_A_RES = UPSET_IN_A + 32;
localparam UPSET_IN_B = UPSET_IN_A_RES + 7;
localparam UPSET_IN_B_RES = UPSET_IN_B + 32;
localparam UPSET_IN_W = UPSET_IN_B_RES + 7;
localparam UPSET_IN_W_RES = UPSET_IN_W + 32;
localparam UPSET_IN_Q = UPSET_IN_W_RES + 7;
localparam UPSET_IN_QINV = UPSET_IN_Q + 32;
localparam UPSET_IN_META = UPSET_IN_QINV + 32;
`ifdef UPSET_R2_INPUT
localparam UPSET_IN_POINTS = UPSET_IN_META + `UPSET_R2_META;
`else
localparam UPSET_IN_POINTS = 0;
`endif

// Called after a falling edge, like the unit tasks.
task automatic upset_input(input integer point);
  integer bit_index;
  begin
`ifdef UPSET_R2_INPUT
    @(posedge `UPSET_R2.clk);
    #1;
    if (point == UPSET_IN_VALID) begin
      `UPSET_R2.g_input.valid_reg = !`UPSET_R2.g_input.valid_reg;
    end else if (point == UPSET_IN_SHADOW) begin
      `UPSET_R2.g_input.shadow_reg = !`UPSET_R2.g_input.shadow_reg;
    end else if (point == UPSET_IN_PARITY) begin
      `UPSET_R2.g_input.parity_reg = !`UPSET_R2.g_input.parity_reg;
    end else if (point == UPSET_IN_MODE) begin
      `UPSET_R2.g_input.mode_reg = !`UPSET_R2.g_input.mode_reg;
    end else if (point < UPSET_IN_A_RES) begin
      bit_index = point - UPSET_IN_A;
      `UPSET_R2.g_input.a_reg[bit_index] = !`UPSET_R2.g_input.a_reg[bit_index];
    end else if (point < UPSET_IN_B) begin
      bit_index = point - UPSET_IN_A_RES;
      `UPSET_R2.g_input.a_res_reg[bit_index] = !`UPSET_R2.g_input.a_res_reg[bit_index];
    end else if (point < UPSET_IN_B_RES) begin
      bit_index = point - UPSET_IN_B;
      `UPSET_R2.g_input.b_reg[bit_index] = !`UPSET_R2.g_input.b_reg[bit_index];
    end else if (point < UPSET_IN_W) begin
      bit_index = point - UPSET_IN_B_RES;
      `UPSET_R2.g_input.b_res_reg[bit_index] = !`UPSET_R2.g_input.b_res_reg[bit_index];
    end else if (point < UPSET_IN_W_RES) begin
      bit_index = point - UPSET_IN_W;
      `UPSET_R2.g_input.w_reg[bit_index] = !`UPSET_R2.g_input.w_reg[bit_index];
    end else if (point < UPSET_IN_Q) begin
      bit_index = point - UPSET_IN_W_RES;
      `UPSET_R2.g_input.w_res_reg[bit_index] = !`UPSET_R2.g_input.w_res_reg[bit_index];
    end else if (point < UPSET_IN_QINV) begin
      bit_index = point - UPSET_IN_Q;
      `UPSET_R2.g_input.q_reg[bit_index] = !`UPSET_R2.g_input.q_reg[bit_index];
    end else if (point < UPSET_IN_META) begin
      bit_index = point - UPSET_IN_QINV;
      `UPSET_R2.g_input.qinv_reg[bit_index] = !`UPSET_R2.g_input.qinv_reg[bit_index];
    end else begin
      bit_index = point - UPSET_IN_META;
      `UPSET_R2.g_input.meta_reg[bit_index] = !`UPSET_R2.g_input.meta_reg[bit_index];
    end
`endif
  end
endtask

// The butterfly's own checker is told as well as the unit's.
task automatic upset_note;
`ifdef LMF_SVA
`ifndef LMF_UPSET_NO_CHECKERS
  `UPSET_R2.u_lmf_bfly_r2_chk.upsets = `UPSET_R2.u_lmf_bfly_r2_chk.upsets + 1;
`endif
`endif
endtask
