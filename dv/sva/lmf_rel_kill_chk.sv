// Queue invariants of the kill sequencer.
module lmf_rel_kill_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] down_reg,
    input logic [15:0] dead_reg,
    input logic [15:0] pend_reg,
    input logic [15:0] oldest,
    input logic        kill_valid_reg,
    input logic [ 3:0] kill_ctx_reg
);

  a_pend_down :
  assert property (@(posedge clk) disable iff (!rst_n) (pend_reg & ~down_reg) == '0)
  else $error("queued context not marked down");

  a_dead_down :
  assert property (@(posedge clk) disable iff (!rst_n) ((dead_reg & ~down_reg) | (dead_reg & pend_reg)) == '0)
  else $error("killed context queued again or not down");

  a_killed_state :
  assert property (@(posedge clk) disable iff (!rst_n) kill_valid_reg |->
      down_reg[kill_ctx_reg] && !pend_reg[kill_ctx_reg] && !dead_reg[kill_ctx_reg])
  else $error("context under kill is queued, dead or not down");

  a_one_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) (pend_reg != '0) |-> $onehot(oldest))
  else $error("queue has no single oldest context");

  a_start_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) (pend_reg != '0) && !kill_valid_reg |=>
      kill_valid_reg)
  else $error("queued context not taken by an idle sequencer");

endmodule
