// SECDED encoder and decoder against a reference built from the documented column rule.
module tb_secded;

  localparam WATCHDOG_CYCLES = 2000000;
  localparam SINGLE_WORDS = 2000;
  localparam DOUBLE_WORDS = 200;
  localparam POISON_WORDS = 2000;
  localparam CODE_WIDTH = 39;
  localparam DATA_WIDTH = 32;

  reg                      clk = 1'b0;
  integer                  cycles = 0;
  integer                  errors = 0;
  integer                  seed;
  integer                  count;
  integer                  first;
  integer                  second;
  integer                  clean_checks = 0;
  integer                  single_checks = 0;
  integer                  double_checks = 0;
  integer                  poison_checks = 0;

  reg     [DATA_WIDTH-1:0] enc_data;
  wire    [CODE_WIDTH-1:0] enc_code;
  reg     [CODE_WIDTH-1:0] dec_code;
  wire    [DATA_WIDTH-1:0] dec_data;
  wire                     dec_single;
  wire                     dec_double;

  reg     [           6:0] columns           [0:DATA_WIDTH-1];
  reg     [DATA_WIDTH-1:0] word;
  reg     [CODE_WIDTH-1:0] codeword;

  // DUTS
  lmf_secded_enc u_enc (
      .data(enc_data),
      .code(enc_code)
  );

  lmf_secded_dec u_dec (
      .code  (dec_code),
      .data  (dec_data),
      .single(dec_single),
      .double(dec_double)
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

  // REFERENCE CODE
  // Data columns are the weight-3 subsets of the seven check bits in lexicographic order, without
  // {0,1,5}, {2,3,6} and {4,5,6}.
  task automatic build_columns;
    integer a;
    integer b;
    integer c;
    integer next;
    reg [6:0] column;
    begin
      next = 0;
      for (a = 0; a < 7; a = a + 1)
      for (b = a + 1; b < 7; b = b + 1)
      for (c = b + 1; c < 7; c = c + 1) begin
        column = 7'd0;
        column[a] = 1'b1;
        column[b] = 1'b1;
        column[c] = 1'b1;
        if (column != 7'b0100011 && column != 7'b1001100 && column != 7'b1110000) begin
          columns[next] = column;
          next = next + 1;
        end
      end
      if (next != DATA_WIDTH) begin
        errors = errors + 1;
        $display("FAIL reference has %0d columns", next);
      end
    end
  endtask

  function automatic [CODE_WIDTH-1:0] reference_encode(input [DATA_WIDTH-1:0] value);
    integer index;
    reg [6:0] check;
    begin
      check = 7'd0;
      for (index = 0; index < DATA_WIDTH; index = index + 1)
      if (value[index]) check = check ^ columns[index];
      reference_encode = {check, value};
    end
  endfunction

  // CHECK TASKS
  task automatic fail(input [8*16-1:0] label, input [CODE_WIDTH-1:0] code);
    begin
      errors = errors + 1;
      if (errors < 20)
        $display(
            "FAIL %0s code %h data %h single %b double %b",
            label,
            code,
            dec_data,
            dec_single,
            dec_double
        );
    end
  endtask

  task automatic check_encode(input [DATA_WIDTH-1:0] value);
    begin
      enc_data = value;
      #1;
      if (enc_code !== reference_encode(value)) fail("encode", enc_code);
    end
  endtask

  task automatic expect_clean(input [CODE_WIDTH-1:0] code, input [DATA_WIDTH-1:0] value);
    begin
      dec_code = code;
      #1;
      clean_checks = clean_checks + 1;
      if (dec_data !== value || dec_single !== 1'b0 || dec_double !== 1'b0) fail("clean", code);
    end
  endtask

  task automatic expect_single(input [CODE_WIDTH-1:0] code, input [DATA_WIDTH-1:0] value);
    begin
      dec_code = code;
      #1;
      single_checks = single_checks + 1;
      if (dec_data !== value || dec_single !== 1'b1 || dec_double !== 1'b0) fail("single", code);
    end
  endtask

  task automatic expect_double(input [8*16-1:0] label, input [CODE_WIDTH-1:0] code);
    begin
      dec_code = code;
      #1;
      if (dec_single !== 1'b0 || dec_double !== 1'b1) fail(label, code);
    end
  endtask

  function automatic [CODE_WIDTH-1:0] flip(input [CODE_WIDTH-1:0] code, input integer position);
    begin
      flip = code;
      flip[position] = ~flip[position];
    end
  endfunction

  function automatic [CODE_WIDTH-1:0] poison(input [CODE_WIDTH-1:0] code);
    begin
      poison = {~code[CODE_WIDTH-1:DATA_WIDTH], code[DATA_WIDTH-1:0]};
    end
  endfunction

  // STIMULUS
  initial begin
    enc_data = {DATA_WIDTH{1'b0}};
    dec_code = {CODE_WIDTH{1'b0}};
    seed = 39;
    count = $urandom(seed);
    build_columns;

    // encoder, directed and random
    check_encode(32'h0000_0000);
    check_encode(32'hffff_ffff);
    for (count = 0; count < DATA_WIDTH; count = count + 1) check_encode(32'd1 << count);
    for (count = 0; count < 20000; count = count + 1) check_encode($urandom);

    // clean words and every single error
    for (count = 0; count < SINGLE_WORDS; count = count + 1) begin
      word = (count < 2) ? {DATA_WIDTH{count[0]}} : $urandom;
      codeword = reference_encode(word);
      expect_clean(codeword, word);
      for (first = 0; first < CODE_WIDTH; first = first + 1)
      expect_single(flip(codeword, first), word);
    end

    // every double error
    for (count = 0; count < DOUBLE_WORDS; count = count + 1) begin
      word = (count < 2) ? {DATA_WIDTH{count[0]}} : $urandom;
      codeword = reference_encode(word);
      for (first = 0; first < CODE_WIDTH; first = first + 1)
      for (second = first + 1; second < CODE_WIDTH; second = second + 1) begin
        expect_double("double", flip(flip(codeword, first), second));
        double_checks = double_checks + 1;
      end
    end

    // poison, alone and with every further single upset
    for (count = 0; count < POISON_WORDS; count = count + 1) begin
      word = (count < 2) ? {DATA_WIDTH{count[0]}} : $urandom;
      codeword = poison(reference_encode(word));
      expect_double("poison", codeword);
      poison_checks = poison_checks + 1;
      for (first = 0; first < CODE_WIDTH; first = first + 1) begin
        expect_double("poison+1", flip(codeword, first));
        poison_checks = poison_checks + 1;
      end
    end

    // all-ones readout
    expect_double("all ones", {CODE_WIDTH{1'b1}});

    $display("checked %0d clean, %0d single, %0d double, %0d poison", clean_checks, single_checks,
             double_checks, poison_checks);
    if (errors == 0) $display("PASS secded");
    else $display("FAIL secded %0d errors", errors);
    $finish;
  end

endmodule
