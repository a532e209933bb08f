// Element-wise product of two resident 65,536-word limbs at 256 lanes, timed from issue.
module tb_mau_target;

  mau_bench #(
      .LANES(256)
  ) bench ();

endmodule
