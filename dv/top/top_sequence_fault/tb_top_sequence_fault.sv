module tb_top_sequence_fault;

  lmf_top_harness #(
      .LANES     (16),
      .PAGES     (512),
      .MAX_CYCLES(200000)
  ) top ();

  initial top.run("top_sequence_fault");

endmodule
