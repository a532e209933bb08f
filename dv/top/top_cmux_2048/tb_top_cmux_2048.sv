module tb_top_cmux_2048;

  lmf_top_harness #(
      .LANES     (16),
      .PAGES     (512),
      .MAX_CYCLES(200000)
  ) top ();

  initial top.run("top_cmux_2048");

endmodule
