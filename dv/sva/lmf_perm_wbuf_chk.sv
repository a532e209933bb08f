// Write side of the permutation unit: credits cover every buffered and travelling row.
module lmf_perm_wbuf_chk #(
    parameter DEPTH = 12
) (
    input wire       clk,
    input wire       rst_n,
    input wire [3:0] free_reg,
    input wire       credit_take,
    input wire       push,
    input wire [3:0] used_reg,
    input wire       head_valid,
    input wire       head_ready,
    input wire       spm_req_valid,
    input wire       op_stop
);

  a_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) free_reg <= DEPTH);

  // Rows in the buffer never exceed the credits taken for them.
  a_rows_covered :
  assert property (@(posedge clk) disable iff (!rst_n) used_reg + free_reg <= DEPTH);

  a_take_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) credit_take |-> free_reg != 0);

  a_push_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> used_reg < DEPTH || head_ready);

  a_write_only_live :
  assert property (@(posedge clk) disable iff (!rst_n) spm_req_valid && op_stop |-> $past(
      spm_req_valid
  ));

  // A stop ends only when the next operation is accepted, and by then every row of the stopped
  // operation has left the buffer and returned its credit.
  a_empty_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      op_stop
  ) |-> !head_valid && free_reg == DEPTH);

  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) head_valid && head_ready && !spm_req_valid);

endmodule
