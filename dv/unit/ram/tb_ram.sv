// RAM wrappers against a reference array, across flop, exact-macro and tiled shapes.

// SINGLE-PORT HARNESS
module ram_sp_harness #(
    parameter DEPTH = 64,
    parameter WIDTH = 32,
    parameter EXPECT_FLOPS = 1,
    parameter EXPECT_MACRO_DEPTH = 0,
    parameter EXPECT_MACRO_WIDTH = 0,
    parameter EXPECT_BANKS = 1,
    parameter EXPECT_SLICES = 1,
    parameter OPERATIONS = 6000
) (
    input wire clk,
    input wire start,
    output reg done,
    output reg [31:0] errors
);

  localparam ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  reg                      en;
  reg                      we;
  reg     [ADDR_WIDTH-1:0] addr;
  reg     [     WIDTH-1:0] wdata;
  wire    [     WIDTH-1:0] rdata;

  reg     [     WIDTH-1:0] model        [0:DEPTH-1];
  reg     [     WIDTH-1:0] expected;
  reg                      expect_valid;
  integer                  step;
  integer                  choice;
  reg                      started;

  lmf_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic [WIDTH-1:0] random_word(input integer unused);
    integer word;
    begin
      random_word = {WIDTH{1'b0}};
      for (word = 0; word < (WIDTH + 31) / 32; word = word + 1)
      random_word = (random_word << 32) | $urandom;
    end
  endfunction

  function automatic [ADDR_WIDTH-1:0] random_address(input integer unused);
    begin
      // Half of the accesses fall on eight addresses to revisit fresh writes.
      if ($urandom % 2) random_address = ($urandom % 8) % DEPTH;
      else random_address = $urandom % DEPTH;
    end
  endfunction

  initial begin
    en = 1'b0;
    we = 1'b0;
    addr = {ADDR_WIDTH{1'b0}};
    wdata = {WIDTH{1'b0}};
    done = 1'b0;
    errors = 0;
    step = 0;
    started = 1'b0;
    expect_valid = 1'b0;
    expected = {WIDTH{1'b0}};
    if (EXPECT_FLOPS != 0) begin
      if (u_ram.KIND != u_ram.KIND_FLOPS) begin
        errors = errors + 1;
        $display("FAIL sp %0dx%0d is not a flop array", DEPTH, WIDTH);
      end
    end else if (u_ram.KIND == u_ram.KIND_FLOPS || u_ram.MACRO_DEPTH != EXPECT_MACRO_DEPTH ||
                 u_ram.MACRO_WIDTH != EXPECT_MACRO_WIDTH || u_ram.BANKS != EXPECT_BANKS ||
                 u_ram.SLICES != EXPECT_SLICES) begin
      errors = errors + 1;
      $display("FAIL sp %0dx%0d maps to %0d x %0d of %0dx%0d", DEPTH, WIDTH, u_ram.BANKS,
               u_ram.SLICES, u_ram.MACRO_DEPTH, u_ram.MACRO_WIDTH);
    end
  end

  // The operation on the ports is taken by the RAM at this edge. Its read result is checked at
  // the next edge, and idle cycles check that the last read data holds.
  always @(posedge clk) begin
    if (start) started <= 1'b1;
    if (expect_valid && rdata !== expected) begin
      errors = errors + 1;
      if (errors < 10)
        $display(
            "FAIL sp %0dx%0d step %0d rdata %h expected %h", DEPTH, WIDTH, step, rdata, expected
        );
    end
    if (en && we) begin
      model[addr]  = wdata;
      expect_valid = 1'b0;
    end else if (en) begin
      expected = model[addr];
      expect_valid = 1'b1;
    end

    if (started && !done) begin
      step = step + 1;
      if (step <= DEPTH) begin
        en <= 1'b1;
        we <= 1'b1;
        addr <= step - 1;
        wdata <= random_word(0);
      end else if (step <= DEPTH + OPERATIONS) begin
        choice = $urandom % 10;
        en <= (choice < 8);
        we <= (choice < 4);
        addr <= random_address(0);
        wdata <= random_word(0);
      end else begin
        en <= 1'b0;
        we <= 1'b0;
        if (step > DEPTH + OPERATIONS + 2) done <= 1'b1;
      end
    end
  end

endmodule

// ONE-READ ONE-WRITE HARNESS
module ram_1r1w_harness #(
    parameter DEPTH = 32,
    parameter WIDTH = 64,
    parameter EXPECT_FLOPS = 1,
    parameter EXPECT_MACRO_DEPTH = 0,
    parameter EXPECT_MACRO_WIDTH = 0,
    parameter EXPECT_BANKS = 1,
    parameter EXPECT_SLICES = 1,
    parameter OPERATIONS = 6000
) (
    input wire clk,
    input wire start,
    output reg done,
    output reg [31:0] errors
);

  localparam ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  reg                      re;
  reg     [ADDR_WIDTH-1:0] raddr;
  wire    [     WIDTH-1:0] rdata;
  reg                      we;
  reg     [ADDR_WIDTH-1:0] waddr;
  reg     [     WIDTH-1:0] wdata;

  reg     [     WIDTH-1:0] model        [0:DEPTH-1];
  reg     [     WIDTH-1:0] expected;
  reg                      expect_valid;
  integer                  step;
  integer                  collisions;
  reg                      started;

  lmf_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata)
  );

  function automatic [WIDTH-1:0] random_word(input integer unused);
    integer word;
    begin
      random_word = {WIDTH{1'b0}};
      for (word = 0; word < (WIDTH + 31) / 32; word = word + 1)
      random_word = (random_word << 32) | $urandom;
    end
  endfunction

  function automatic [ADDR_WIDTH-1:0] random_address(input integer unused);
    begin
      if ($urandom % 2) random_address = ($urandom % 8) % DEPTH;
      else random_address = $urandom % DEPTH;
    end
  endfunction

  initial begin
    re = 1'b0;
    we = 1'b0;
    raddr = {ADDR_WIDTH{1'b0}};
    waddr = {ADDR_WIDTH{1'b0}};
    wdata = {WIDTH{1'b0}};
    done = 1'b0;
    errors = 0;
    step = 0;
    collisions = 0;
    started = 1'b0;
    expect_valid = 1'b0;
    expected = {WIDTH{1'b0}};
    if (EXPECT_FLOPS != 0) begin
      if (u_ram.KIND != u_ram.KIND_FLOPS) begin
        errors = errors + 1;
        $display("FAIL 1r1w %0dx%0d is not a flop array", DEPTH, WIDTH);
      end
    end else if (u_ram.KIND == u_ram.KIND_FLOPS || u_ram.MACRO_DEPTH != EXPECT_MACRO_DEPTH ||
                 u_ram.MACRO_WIDTH != EXPECT_MACRO_WIDTH || u_ram.BANKS != EXPECT_BANKS ||
                 u_ram.SLICES != EXPECT_SLICES) begin
      errors = errors + 1;
      $display("FAIL 1r1w %0dx%0d maps to %0d x %0d of %0dx%0d", DEPTH, WIDTH, u_ram.BANKS,
               u_ram.SLICES, u_ram.MACRO_DEPTH, u_ram.MACRO_WIDTH);
    end
  end

  // Read data holds while re is low, through writes to any address. A read of the word being
  // written in the same cycle is undefined and is not checked.
  always @(posedge clk) begin
    if (start) started <= 1'b1;
    if (expect_valid && rdata !== expected) begin
      errors = errors + 1;
      if (errors < 10)
        $display(
            "FAIL 1r1w %0dx%0d step %0d rdata %h expected %h", DEPTH, WIDTH, step, rdata, expected
        );
    end
    if (re && we && raddr == waddr) begin
      expect_valid = 1'b0;
      collisions   = collisions + 1;
    end else if (re) begin
      expected = model[raddr];
      expect_valid = 1'b1;
    end
    if (we) model[waddr] = wdata;

    if (started && !done) begin
      step = step + 1;
      if (step <= DEPTH) begin
        re <= 1'b0;
        we <= 1'b1;
        waddr <= step - 1;
        wdata <= random_word(0);
      end else if (step <= DEPTH + OPERATIONS) begin
        re <= ($urandom % 4) != 0;
        we <= ($urandom % 2) != 0;
        raddr <= random_address(0);
        waddr <= random_address(0);
        wdata <= random_word(0);
      end else begin
        re <= 1'b0;
        we <= 1'b0;
        if (step > DEPTH + OPERATIONS + 2) begin
          done <= 1'b1;
          if (collisions == 0) begin
            errors = errors + 1;
            $display("FAIL 1r1w %0dx%0d never read and wrote one address together", DEPTH, WIDTH);
          end
        end
      end
    end
  end

endmodule

module tb_ram;

  localparam WATCHDOG_CYCLES = 200000;
  localparam HARNESSES = 8;

  reg                     clk = 1'b0;
  reg                     start = 1'b0;
  integer                 cycles = 0;
  integer                 seed;
  integer                 index;
  integer                 total_errors;
  wire    [HARNESSES-1:0] done;
  wire    [         31:0] errors       [0:HARNESSES-1];
  wire    [         38:0] lane_probe;

  // SINGLE-PORT SHAPES
  ram_sp_harness #(
      .DEPTH(64),
      .WIDTH(32),
      .EXPECT_FLOPS(1)
  ) u_sp_flops (
      .clk   (clk),
      .start (start),
      .done  (done[0]),
      .errors(errors[0])
  );

  ram_sp_harness #(
      .DEPTH(2048),
      .WIDTH(39),
      .EXPECT_FLOPS(0),
      .EXPECT_MACRO_DEPTH(2048),
      .EXPECT_MACRO_WIDTH(39),
      .EXPECT_BANKS(1),
      .EXPECT_SLICES(1)
  ) u_sp_lane (
      .clk   (clk),
      .start (start),
      .done  (done[1]),
      .errors(errors[1])
  );

  ram_sp_harness #(
      .DEPTH(256),
      .WIDTH(39),
      .EXPECT_FLOPS(0),
      .EXPECT_MACRO_DEPTH(128),
      .EXPECT_MACRO_WIDTH(64),
      .EXPECT_BANKS(2),
      .EXPECT_SLICES(1)
  ) u_sp_small_lane (
      .clk   (clk),
      .start (start),
      .done  (done[2]),
      .errors(errors[2])
  );

  ram_sp_harness #(
      .DEPTH(300),
      .WIDTH(70),
      .EXPECT_FLOPS(0),
      .EXPECT_MACRO_DEPTH(64),
      .EXPECT_MACRO_WIDTH(28),
      .EXPECT_BANKS(5),
      .EXPECT_SLICES(3)
  ) u_sp_tiled (
      .clk   (clk),
      .start (start),
      .done  (done[3]),
      .errors(errors[3])
  );

  ram_sp_harness #(
      .DEPTH(8192),
      .WIDTH(39),
      .EXPECT_FLOPS(0),
      .EXPECT_MACRO_DEPTH(2048),
      .EXPECT_MACRO_WIDTH(39),
      .EXPECT_BANKS(4),
      .EXPECT_SLICES(1)
  ) u_sp_deep (
      .clk   (clk),
      .start (start),
      .done  (done[4]),
      .errors(errors[4])
  );

  // ONE-READ ONE-WRITE SHAPES
  ram_1r1w_harness #(
      .DEPTH(32),
      .WIDTH(64),
      .EXPECT_FLOPS(1)
  ) u_1r1w_flops (
      .clk   (clk),
      .start (start),
      .done  (done[5]),
      .errors(errors[5])
  );

  ram_1r1w_harness #(
      .DEPTH(64),
      .WIDTH(128),
      .EXPECT_FLOPS(0),
      .EXPECT_MACRO_DEPTH(64),
      .EXPECT_MACRO_WIDTH(64),
      .EXPECT_BANKS(1),
      .EXPECT_SLICES(2)
  ) u_1r1w_wide (
      .clk   (clk),
      .start (start),
      .done  (done[6]),
      .errors(errors[6])
  );

  ram_1r1w_harness #(
      .DEPTH(200),
      .WIDTH(39),
      .EXPECT_FLOPS(0),
      .EXPECT_MACRO_DEPTH(128),
      .EXPECT_MACRO_WIDTH(64),
      .EXPECT_BANKS(2),
      .EXPECT_SLICES(1)
  ) u_1r1w_deep (
      .clk   (clk),
      .start (start),
      .done  (done[7]),
      .errors(errors[7])
  );

  // The scratchpad lane shape must be exactly one fakeram7_2048x39 under this name.
  assign lane_probe = u_sp_lane.u_ram.g_macros.g_bank[0].g_slice[0].g_2048x39.u_macro.rd_out;

  // CLOCK AND WATCHDOG
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog after %0d cycles", cycles);
      $finish;
    end
  end

  initial begin
    seed  = 2048;
    index = $urandom(seed);
    repeat (4) @(posedge clk);
    start <= 1'b1;
    wait (&done);
    @(posedge clk);
    total_errors = 0;
    for (index = 0; index < HARNESSES; index = index + 1)
    total_errors = total_errors + errors[index];
    if (lane_probe !== u_sp_lane.rdata) begin
      total_errors = total_errors + 1;
      $display("FAIL lane macro output is not the wrapper read data");
    end
    if (total_errors == 0) $display("PASS ram");
    else $display("FAIL ram %0d errors", total_errors);
    $finish;
  end

endmodule
