// Write-port recheck of a data word against the residue carried with it.
module lmf_res_check (
    input  wire [31:0] data,
    input  wire [ 6:0] residue,
    output wire        mismatch
);

  localparam DATA_WIDTH = 32;
  localparam RESIDUE_WIDTH = 7;

  wire [RESIDUE_WIDTH-1:0] data_residue;

  lmf_res127 #(
      .WIDTH(DATA_WIDTH)
  ) u_res127 (
      .value  (data),
      .residue(data_residue)
  );

  // A carried residue of 127 is not canonical and always mismatches.
  assign mismatch = (data_residue != residue);

endmodule
