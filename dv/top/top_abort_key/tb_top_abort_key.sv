module tb_top_abort_key;

  lmf_top_harness #(
      .LANES     (16),
      .PAGES     (256),
      .MAX_CYCLES(200000)
  ) top ();

  initial top.run("top_abort_key");

endmodule
