// Butterfly array: the two layer-2 feeds never meet, and results appear one layer or two after launch.
`include "lmf_ntt_defs.vh"

module lmf_ntt_core_chk (
    input wire clk,
    input wire rst_n,
    input wire chain,
    input wire side,
    input wire lc_valid,
    input wire lc_radix4,
    input wire oc_valid
);

  localparam BFLY_LAT = `LMF_NTT_BFLY_LAT;

  a_layer_two_one_feed :
  assert property (@(posedge clk) disable iff (!rst_n) !(chain && side));

  a_radix2_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      lc_valid && !lc_radix4 |-> ##BFLY_LAT oc_valid);

  a_radix4_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      lc_valid && lc_radix4 |-> ##(2 * BFLY_LAT) oc_valid);

endmodule
