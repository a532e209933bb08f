module tb_top_contain_uncorr_stored;

  lmf_top_harness #(
      .LANES     (16),
      .PAGES     (256),
      .MAX_CYCLES(200000)
  ) top ();

  initial top.run("top_contain_uncorr_stored");

endmodule
