// Allocation and release handshakes inside the page pipeline.
module lmf_mmu_xlt_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       alloc_valid,
    input logic       alloc_done,
    input logic       alloc_for_write,
    input logic       prel_valid,
    input logic [2:0] prel_queued,
    input logic       grow_valid,
    input logic [3:0] grow_count
);

  a_alloc_held :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid && !alloc_done |=> alloc_valid)
  else $error("allocation request dropped");
  a_alloc_only_writers :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> alloc_for_write)
  else $error("allocation for a source operand");
  a_release_room :
  assert property (@(posedge clk) disable iff (!rst_n) prel_valid |-> (prel_queued < 4))
  else $error("release block pushed into a full pool queue");
  a_grow_size :
  assert property (@(posedge clk) disable iff (!rst_n) grow_valid |-> ((grow_count >= 1) && (grow_count <= 8)))
  else $error("block allocation of an impossible size");

endmodule
