// Read sequencer of the permutation unit: request queue room, read pipe and table users.
module lmf_perm_gen_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       g3_valid_reg,
    input wire       fifo_unused_ready,
    input wire [2:0] pipe_valid_reg,
    input wire       spm_rsp_valid,
    input wire       users_dec,
    input wire       users_dec_parity,
    input wire [1:0] users_zero,
    input wire       issue,
    input wire       drop,
    input wire       op_stop
);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) g3_valid_reg |-> fifo_unused_ready);

  a_pipe_matches_port :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_valid_reg[2] == spm_rsp_valid);

  // A stopped operation leaves its table counts behind, and the next operation clears them.
  a_users_balanced :
  assert property (@(posedge clk) disable iff (!rst_n)
      users_dec && !op_stop |-> !users_zero[users_dec_parity]);

  a_issue_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(issue && drop));

endmodule
