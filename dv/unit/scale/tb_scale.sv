// Scaling unit test at 16 lanes, four lanes of arithmetic.
module tb_scale;

  scale_bench #(
      .LANES(16)
  ) bench ();

endmodule
