// MAU unit test at 16 lanes.
module tb_mau;

  mau_bench #(
      .LANES(16)
  ) bench ();

endmodule
