// Pick invariants of the command expander: one operation per context in flight, buffer credit.
module lmf_cmd_select_chk #(
    parameter FIFO_DEPTH = 8,
    parameter COUNT_W = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic [       15:0] grant,
    input logic [       15:0] in_pipe,
    input logic [       15:0] in_fifo,
    input logic [       15:0] stale,
    input logic [       15:0] holding,
    input logic [COUNT_W-1:0] flight_count_reg,
    input logic               kill_valid,
    input logic [        3:0] kill_ctx,
    input logic               accept,
    input logic [        3:0] desc_ctx
);

  // ONE IN FLIGHT PER CONTEXT
  a_pick_free :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & (in_pipe | in_fifo | stale)) ==
      16'd0)
  else $error("context picked with an operation in flight");

  a_pipe_or_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) ((in_pipe & in_fifo) | (in_pipe & stale) |
      (in_fifo & stale)) == 16'd0)
  else $error("context in two places between pick and dispatch");

  a_pick_holding :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~holding) == 16'd0)
  else $error("context picked without a command");

  a_no_pick_killed :
  assert property (@(posedge clk) disable iff (!rst_n) kill_valid |-> !grant[kill_ctx])
  else $error("context picked while killed");

  a_kill_clears :
  assert property (@(posedge clk) disable iff (!rst_n) kill_valid |=> !in_pipe[$past(kill_ctx)])
  else $error("operation of a killed context left in the pipeline");

  a_accept_idle :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !holding[desc_ctx])
  else $error("command taken by a busy sequencer");

  // OUTPUT BUFFER CREDIT
  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) flight_count_reg == ($countones(
      in_pipe
  ) + $countones(
      in_fifo
  ) + $countones(
      stale
  )))
  else $error("in-flight count %0d", flight_count_reg);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) flight_count_reg <= FIFO_DEPTH)
  else $error("more operations in flight than buffer places");

endmodule
