// A word fetch and the streams it shares a port with never hold that port together.
module lmf_fetch_share_chk (
    input wire clk,
    input wire rst_n,
    input wire fetch_holds,
    input wire other_holds
);

  a_port_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(fetch_holds && other_holds));

endmodule
