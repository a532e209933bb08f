// Queues and lanes of the control pipeline.
module lmf_mmu_ctl_chk #(
    parameter CTX_W = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             relq_push,
    input logic [      4:0] relq_count,
    input logic             decq_push,
    input logic [      3:0] decq_count,
    input logic             sweepq_push,
    input logic [      2:0] sweepq_count,
    input logic             init_busy,
    input logic             step_taken,
    input logic             sweep_wait,
    input logic             sweep_take,
    input logic             sweep_kill,
    input logic             window_take,
    input logic             window_room,
    input logic             b_s0_valid,
    input logic [CTX_W-1:0] b_s0_ctx,
    input logic             b_s1_valid,
    input logic [CTX_W-1:0] b_s1_ctx,
    input logic             r_s0_sweep,
    input logic [CTX_W-1:0] r_s0_ctx,
    input logic             r_s1_sweep,
    input logic [CTX_W-1:0] r_s1_ctx
);

  localparam int SWEEP_HOLD = 4;

  // QUEUES
  a_relq_room :
  assert property (@(posedge clk) disable iff (!rst_n) relq_push |-> (relq_count < 16))
  else $error("release queue overflow");
  a_decq_room :
  assert property (@(posedge clk) disable iff (!rst_n) decq_push |-> (decq_count < 8))
  else $error("deferred drop queue overflow");
  a_sweepq_room :
  assert property (@(posedge clk) disable iff (!rst_n) sweepq_push |-> (sweepq_count < 4))
  else $error("sweep drop queue overflow");
  a_no_step_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_busy |-> !step_taken)
  else $error("step taken before the handle table is cleared");

  // LANES
  // The latest words of a context are read and written by one lane at a time, so neither lane
  // needs the other's handle writes forwarded.
  wire sweep_s0_meets = r_s0_sweep && ((b_s0_valid && (b_s0_ctx == r_s0_ctx)) || (b_s1_valid && (b_s1_ctx == r_s0_ctx)));
  wire sweep_s1_meets = r_s1_sweep && ((b_s0_valid && (b_s0_ctx == r_s1_ctx)) || (b_s1_valid && (b_s1_ctx == r_s1_ctx)));

  a_sweep_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !sweep_s0_meets && !sweep_s1_meets)
  else $error("sweep step beside a bind step of its own context");

  // SWEEP HOLD
  // Retire steps taken past one waiting sweep step, counted until the sweep step is taken.
  int passed;

  always @(posedge clk) begin
    if (!rst_n || !sweep_wait) passed <= 0;
    else if (window_take) passed <= passed + 1;
  end

  a_sweep_passed :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_wait && window_take |-> passed < SWEEP_HOLD)
  else $error("sweep step passed by more retire steps than the hold allows");
  a_sweep_goes :
  assert property (@(posedge clk) disable iff (!rst_n) (passed == SWEEP_HOLD) && window_room |->
      sweep_take)
  else $error("sweep step held after the hold ran out");
  a_kill_sweep_goes :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_kill && (passed >= 1) && window_room |->
      sweep_take)
  else $error("kill sweep step passed by more than one retire step");

endmodule
