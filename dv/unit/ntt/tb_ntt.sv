// NTT unit at 16 lanes: degrees 1,024 to 4,096, batches, queueing, kill and fault cases.
module tb_ntt;

  ntt_bench #(
      .LANES(16)
  ) bench ();

endmodule
