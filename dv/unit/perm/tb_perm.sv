// Permutation unit at 16 lanes: every opcode at degrees 1,024 to 65,536, faults, kill and reset.
module tb_perm;

  perm_bench #(.LANES(16)) bench ();

endmodule
