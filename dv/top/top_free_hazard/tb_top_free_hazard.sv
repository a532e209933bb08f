module tb_top_free_hazard;

  lmf_top_harness #(
      .LANES     (16),
      .PAGES     (256),
      .MAX_CYCLES(300000)
  ) top ();

  initial top.run("top_free_hazard");

endmodule
