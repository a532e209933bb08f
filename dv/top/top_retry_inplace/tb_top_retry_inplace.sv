module tb_top_retry_inplace;

  lmf_top_harness #(
      .LANES     (16),
      .PAGES     (256),
      .MAX_CYCLES(200000)
  ) top ();

  initial top.run("top_retry_inplace");

endmodule
