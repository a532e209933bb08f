// A row queue is never pushed when full and never taken when empty.
module lmf_mau_rowq_chk #(
    parameter COUNT_W = 4
) (
    input wire               clk,
    input wire               rst_n,
    input wire               store,
    input wire               store_ready,
    input wire               take,
    input wire               head_valid,
    input wire [COUNT_W-1:0] count,
    input wire [COUNT_W-1:0] count_slot0,
    input wire [COUNT_W-1:0] count_slot1
);

  a_store_fits :
  assert property (@(posedge clk) disable iff (!rst_n) store |-> store_ready);

  a_take_has_head :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> head_valid);

  a_slot_counts :
  assert property (@(posedge clk) disable iff (!rst_n) count == count_slot0 + count_slot1);

endmodule
