// Full-size 65,536-point forward NTT, cold and prefetched, against the 4,800-cycle target.
module tb_ntt_target;

  ntt_bench #(
      .LANES(256),
      .WATCHDOG(200000)
  ) bench ();

endmodule
