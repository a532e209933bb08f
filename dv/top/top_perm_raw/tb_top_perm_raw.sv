module tb_top_perm_raw;

  lmf_top_harness #(
      .LANES     (16),
      .PAGES     (256),
      .MAX_CYCLES(300000)
  ) top ();

  initial top.run("top_perm_raw");

endmodule
