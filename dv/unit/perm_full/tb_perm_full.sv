// Permutation unit at the full 256 lanes: every opcode, faults and throughput at 65,536 points.
module tb_perm_full;

  perm_bench #(.LANES(256)) bench ();

endmodule
