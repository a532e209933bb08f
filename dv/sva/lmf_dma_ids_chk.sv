module lmf_dma_ids_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       free_any,
    input logic       alloc_valid,
    input logic       alloc_to_free,
    input logic       r_valid,
    input logic       r_busy,
    input logic [4:0] r_beat,
    input logic [4:0] r_beats,
    input logic       b_valid,
    input logic       b_busy,
    input logic [1:0] b_bursts
);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> free_any && alloc_to_free)
  else $error("ID allocated with none free");
  a_r_busy :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> r_busy && r_beat < r_beats)
  else $error("read beat for a free ID or past its chunk");
  a_b_busy :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> b_busy && b_bursts != 2'd0)
  else $error("write response for a free ID");

  c_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) !free_any);

endmodule
