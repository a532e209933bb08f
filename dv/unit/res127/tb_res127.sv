// Residue generator and write-port recheck against a plain modulo in the testbench.
module tb_res127;

  localparam WATCHDOG_CYCLES = 2000000;
  localparam RANDOM_VECTORS = 100000;
  localparam WIDE_WIDTH = 448;

  reg                      clk = 1'b0;
  integer                  cycles = 0;
  integer                  errors = 0;
  integer                  count;
  integer                  bit_index;
  integer                  seed;

  reg     [           6:0] value_7;
  reg     [          13:0] value_14;
  reg     [          31:0] value_32;
  reg     [          32:0] value_33;
  reg     [          63:0] value_64;
  reg     [WIDE_WIDTH-1:0] value_wide;
  wire    [           6:0] residue_7;
  wire    [           6:0] residue_14;
  wire    [           6:0] residue_32;
  wire    [           6:0] residue_33;
  wire    [           6:0] residue_64;
  wire    [           6:0] residue_wide;

  reg     [          31:0] check_data;
  reg     [           6:0] check_residue;
  wire                     mismatch;

  // DUTS
  lmf_res127 #(
      .WIDTH(7)
  ) u_res_7 (
      .value  (value_7),
      .residue(residue_7)
  );
  lmf_res127 #(
      .WIDTH(14)
  ) u_res_14 (
      .value  (value_14),
      .residue(residue_14)
  );
  lmf_res127 #(
      .WIDTH(32)
  ) u_res_32 (
      .value  (value_32),
      .residue(residue_32)
  );
  lmf_res127 #(
      .WIDTH(33)
  ) u_res_33 (
      .value  (value_33),
      .residue(residue_33)
  );
  lmf_res127 #(
      .WIDTH(64)
  ) u_res_64 (
      .value  (value_64),
      .residue(residue_64)
  );
  lmf_res127 #(
      .WIDTH(WIDE_WIDTH)
  ) u_res_wide (
      .value  (value_wide),
      .residue(residue_wide)
  );
  lmf_res_check u_res_check (
      .data    (check_data),
      .residue (check_residue),
      .mismatch(mismatch)
  );

  // CLOCK AND WATCHDOG
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog after %0d cycles", cycles);
      $finish;
    end
  end

  // REFERENCE
  function automatic [6:0] mod127(input [WIDE_WIDTH-1:0] value);
    reg [WIDE_WIDTH-1:0] remainder;
    begin
      remainder = value % 127;
      mod127 = remainder[6:0];
    end
  endfunction

  task automatic expect_residue(input [8*8-1:0] label, input [WIDE_WIDTH-1:0] value,
                                input [6:0] actual);
    begin
      if (actual !== mod127(value)) begin
        errors = errors + 1;
        if (errors < 10)
          $display(
              "FAIL %0s value %0h residue %0d expected %0d", label, value, actual, mod127(value)
          );
      end
    end
  endtask

  task automatic apply_32(input [31:0] value);
    begin
      value_32 = value;
      #1;
      expect_residue("w32", {416'd0, value}, residue_32);
    end
  endtask

  task automatic apply_64(input [63:0] value);
    begin
      value_64 = value;
      #1;
      expect_residue("w64", {384'd0, value}, residue_64);
    end
  endtask

  function automatic [WIDE_WIDTH-1:0] random_wide(input integer dummy);
    integer word;
    begin
      random_wide = {WIDE_WIDTH{1'b0}};
      for (word = 0; word < WIDE_WIDTH / 32; word = word + 1)
      random_wide = {random_wide[WIDE_WIDTH-33:0], $urandom};
    end
  endfunction

  // STIMULUS
  initial begin
    value_7 = 7'd0;
    value_14 = 14'd0;
    value_32 = 32'd0;
    value_33 = 33'd0;
    value_64 = 64'd0;
    value_wide = {WIDE_WIDTH{1'b0}};
    check_data = 32'd0;
    check_residue = 7'd0;
    seed = 127;
    count = $urandom(seed);

    // exhaustive narrow widths
    for (count = 0; count < 128; count = count + 1) begin
      value_7 = count[6:0];
      #1;
      expect_residue("w7", {441'd0, value_7}, residue_7);
    end
    for (count = 0; count < 16384; count = count + 1) begin
      value_14 = count[13:0];
      #1;
      expect_residue("w14", {434'd0, value_14}, residue_14);
    end

    // corner words
    apply_32(32'h0000_0000);
    apply_32(32'hffff_ffff);
    apply_32(32'h0000_007f);
    apply_32(32'h0000_3fff);
    apply_32(32'h7fff_ffff);
    apply_32(32'hfe00_0000);
    for (count = 0; count < 32; count = count + 1) begin
      apply_32(32'd1 << count);
      apply_32(~(32'd1 << count));
      apply_32(32'd127 * (32'd1 << count));
    end
    for (count = 0; count < 256; count = count + 1) begin
      apply_32(32'hffff_ffff - count);
      apply_32(32'd127 * count * 16);
    end
    apply_64(64'hffff_ffff_ffff_ffff);
    apply_64(64'd0);

    // random words
    for (count = 0; count < RANDOM_VECTORS; count = count + 1) begin
      apply_32($urandom);
      apply_64({$urandom, $urandom});
      value_33 = {$urandom, $urandom};
      #1;
      expect_residue("w33", {415'd0, value_33}, residue_33);
    end
    value_wide = {WIDE_WIDTH{1'b1}};
    #1;
    expect_residue("wide", value_wide, residue_wide);
    for (count = 0; count < 2000; count = count + 1) begin
      value_wide = random_wide(0);
      #1;
      expect_residue("wide", value_wide, residue_wide);
    end

    // recheck: matching residues and every single-bit upset of data or residue
    for (count = 0; count < 20000; count = count + 1) begin
      check_data = $urandom;
      check_residue = mod127({416'd0, check_data});
      #1;
      if (mismatch !== 1'b0) begin
        errors = errors + 1;
        $display("FAIL recheck false mismatch data %h residue %0d", check_data, check_residue);
      end
      bit_index = $urandom % 39;
      if (bit_index < 32) check_data[bit_index] = ~check_data[bit_index];
      else check_residue[bit_index-32] = ~check_residue[bit_index-32];
      #1;
      if (mismatch !== 1'b1) begin
        errors = errors + 1;
        $display("FAIL recheck missed upset bit %0d data %h residue %0d", bit_index, check_data,
                 check_residue);
      end
    end
    check_data = 32'd0;
    check_residue = 7'd127;
    #1;
    if (mismatch !== 1'b1) begin
      errors = errors + 1;
      $display("FAIL recheck took residue 127 as canonical zero");
    end

    if (errors == 0) $display("PASS res127");
    else $display("FAIL res127 %0d errors", errors);
    $finish;
  end

endmodule
