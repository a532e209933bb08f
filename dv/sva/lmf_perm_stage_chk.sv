// Staging groups of the permutation unit: allocation, arrivals and selection.
module lmf_perm_stage_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       op_coef,
    input wire       op_stop,
    input wire       alloc,
    input wire       alloc_ok,
    input wire       rd_arrive,
    input wire [1:0] arrive_group,
    input wire [2:0] held_reg,
    input wire [2:0] count_0,
    input wire [2:0] count_1,
    input wire [2:0] count_2,
    input wire       select,
    input wire       credit_ok
);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> alloc_ok);

  a_arrival_into_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_arrive && op_coef && !op_stop |-> held_reg[arrive_group]);

  a_four_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_0 <= 3'd4 && count_1 <= 3'd4 && count_2 <= 3'd4);

  a_three_groups :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_arrive && op_coef && arrive_group == 2'd3));

  // Nothing of a stopped operation is left for the next one to select.
  a_stop_clears_groups :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_stop |=> held_reg == 3'b000 && count_0 == 3'd0 && count_1 == 3'd0 && count_2 == 3'd0);

  a_select_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) select |-> credit_ok && op_coef);

endmodule
