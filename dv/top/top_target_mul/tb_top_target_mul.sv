module tb_top_target_mul;

  lmf_top_harness #(
      .LANES     (256),
      .PAGES     (256),
      .MAX_CYCLES(100000)
  ) top ();

  initial top.run("top_target_mul");

endmodule
