module tb_top_regs;

  lmf_top_harness #(
      .LANES     (16),
      .PAGES     (256),
      .MAX_CYCLES(100000)
  ) top ();

  initial top.run("top_regs");

endmodule
