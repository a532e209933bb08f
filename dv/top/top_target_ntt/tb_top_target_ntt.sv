module tb_top_target_ntt;

  lmf_top_harness #(
      .LANES     (256),
      .PAGES     (256),
      .MAX_CYCLES(200000)
  ) top ();

  initial top.run("top_target_ntt");

endmodule
