// Queues of the control pipeline.
module lmf_mmu_ctl_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       relq_push,
    input logic [4:0] relq_count,
    input logic       decq_push,
    input logic [3:0] decq_count,
    input logic       init_busy,
    input logic       step_taken
);

  // QUEUES
  a_relq_room :
  assert property (@(posedge clk) disable iff (!rst_n) relq_push |-> (relq_count < 16))
  else $error("release queue overflow");
  a_decq_room :
  assert property (@(posedge clk) disable iff (!rst_n) decq_push |-> (decq_count < 8))
  else $error("deferred drop queue overflow");
  a_no_step_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_busy |-> !step_taken)
  else $error("step taken before the handle table is cleared");

endmodule
