// Kill sweep of the memory manager: one step per written handle, then the acknowledge.
module lmf_mmu_sweep_chk #(
    parameter HANDLES = 256,
    parameter HANDLE_W = 8,
    parameter CTX_W = 4,
    parameter CTXS = 16
) (
    input logic                clk,
    input logic                rst_n,
    input logic                kill_valid,
    input logic [   CTX_W-1:0] kill_ctx,
    input logic                kill_ack,
    input logic                kill_swept,
    input logic                step_take,
    input logic                kill_step,
    input logic [   CTX_W-1:0] step_ctx,
    input logic [HANDLE_W-1:0] step_handle,
    input logic                dst_valid,   // destination bind step taken
    input logic                dst_free,
    input logic [   CTX_W-1:0] dst_ctx,
    input logic [HANDLE_W-1:0] dst_handle,
    input logic                engine_run,
    input logic [   CTX_W-1:0] engine_ctx,
    input logic [    CTXS-1:0] clean
);

  // WRITTEN HANDLES
  // Handles written by a destination bind other than a FREE and not swept since, kept apart from the
  // design's record.
  logic [CTXS*HANDLES-1:0] unswept;

  always @(posedge clk) begin
    if (!rst_n) begin
      unswept <= '0;
    end else begin
      if (step_take) unswept[{step_ctx, step_handle}] <= 1'b0;
      if (dst_valid && !dst_free) unswept[{dst_ctx, dst_handle}] <= 1'b1;
    end
  end

  // STEP COUNTS
  // Steps taken since the kill began, all of them and those of the kill's own sweep, and the
  // handles that the kill's sweep has stepped.
  int kill_steps;
  int all_steps;
  logic [HANDLES-1:0] stepped;
  logic [CTX_W-1:0] counted_ctx;
  logic swept_clean;  // the sweep had ended and the context was clean in the cycle before
  logic repeat_step;

  always @(posedge clk) begin
    if (!rst_n || !kill_valid || (kill_ctx != counted_ctx)) begin
      kill_steps  <= 0;
      all_steps   <= 0;
      stepped     <= '0;
      swept_clean <= 1'b0;
      repeat_step <= 1'b0;
    end else begin
      kill_steps  <= kill_steps + int'(kill_step);
      if (!kill_swept) all_steps <= all_steps + int'(step_take);
      if (kill_step) stepped[step_handle] <= 1'b1;
      repeat_step <= kill_step && stepped[step_handle];
      swept_clean <= kill_swept && clean[kill_ctx];
    end
    counted_ctx <= kill_ctx;
  end

  a_one_step_per_handle :
  assert property (@(posedge clk) disable iff (!rst_n) !repeat_step && (kill_steps <= HANDLES))
  else $error("kill sweep stepped a handle twice");
  a_one_sweep_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) !kill_swept |->
      (all_steps - kill_steps <= HANDLES))
  else $error("kill sweep waited behind more than one job release sweep");
  a_ack_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) kill_ack |->
      kill_swept && (unswept[kill_ctx*HANDLES+:HANDLES] == '0))
  else $error("kill acknowledged with a written handle of its context not swept");
  a_ack_when_clean :
  assert property (@(posedge clk) disable iff (!rst_n) kill_valid && $past(kill_valid && !kill_ack) &&
      (kill_ctx == $past(kill_ctx)) && swept_clean |-> kill_ack)
  else $error("kill not acknowledged after its sweep ended and the context was clean");
  a_no_mark_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) dst_valid && engine_run |->
      (dst_ctx != engine_ctx))
  else $error("destination bind of a context under its sweep");

endmodule
