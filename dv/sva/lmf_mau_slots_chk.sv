// Slot bookkeeping of a streaming unit, which issues into a free slot and completes a live one.
module lmf_mau_slots_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       accept,
    input wire [1:0] valid,
    input wire       iss_ready,
    input wire       done_valid,
    input wire       done_slot,
    input wire [1:0] busy,
    input wire [1:0] ready
);

  reg running;

  always @(posedge clk) begin
    if (!rst_n) running <= 1'b0;
    else running <= 1'b1;
  end

  a_accept_free :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !(&valid));

  a_ready_means_free :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> iss_ready == !(&valid));

  a_done_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> valid[done_slot] && ready[done_slot] && !busy[done_slot]);

endmodule
