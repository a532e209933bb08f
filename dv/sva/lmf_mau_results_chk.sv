// The result queue always has room, and a raised write always carries a row of the writer's slot.
module lmf_mau_results_chk (
    input wire clk,
    input wire rst_n,
    input wire push_valid,
    input wire store_ready,
    input wire writer_holds,
    input wire head_valid,
    input wire head_slot,
    input wire writer_slot
);

  a_result_fits :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> store_ready);

  a_write_own_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_holds |-> head_valid && (head_slot == writer_slot));

endmodule
