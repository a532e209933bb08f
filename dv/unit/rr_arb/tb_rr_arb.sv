// Round-robin arbiter against a pointer model, for several requester counts.

module rr_arb_harness #(
    parameter N = 4
) (
    input  wire        clk,
    input  wire        rst_n,
    output reg  [31:0] errors,
    output reg  [31:0] uses
);

  reg     [N-1:0] request;
  reg             advance;
  wire    [N-1:0] grant;

  integer         pointer;
  integer         offset;
  integer         candidate;
  integer         style;
  reg     [N-1:0] expected;
  reg     [N-1:0] hold;

  lmf_rr_arb #(
      .N(N)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(advance),
      .grant  (grant)
  );

  initial begin
    request = {N{1'b0}};
    advance = 1'b0;
    errors = 0;
    uses = 0;
    pointer = 0;
    style = 0;
    hold = {N{1'b0}};
  end

  // REFERENCE
  // The first requester at or after the pointer, counting up with wrap, wins.
  always @* begin
    expected = {N{1'b0}};
    for (offset = N - 1; offset >= 0; offset = offset - 1) begin
      candidate = (pointer + offset) % N;
      if (request[candidate]) begin
        expected = {N{1'b0}};
        expected[candidate] = 1'b1;
      end
    end
  end

  // CHECK AT THE EDGE
  always @(posedge clk) begin
    if (!rst_n) begin
      pointer = 0;
    end else begin
      if (grant !== expected) begin
        errors = errors + 1;
        if (errors < 10)
          $display(
              "FAIL arb N=%0d request %b grant %b expected %b pointer %0d",
              N,
              request,
              grant,
              expected,
              pointer
          );
      end
      if (advance && (|expected)) begin
        uses = uses + 1;
        for (offset = 0; offset < N; offset = offset + 1) begin
          if (expected[offset]) pointer = (offset + 1) % N;
        end
      end
    end
  end

  // STIMULUS
  // Styles change every 64 cycles: sparse, dense, persistent (held until used) and all-on.
  always @(negedge clk) begin
    if (($urandom % 64) == 0) style = $urandom % 4;
    case (style)
      0: request = $urandom & $urandom;
      1: request = $urandom | $urandom;
      2: begin
        hold = (hold & ~(advance ? grant : {N{1'b0}})) | ($urandom & $urandom & $urandom);
        request = hold;
      end
      default: request = {N{1'b1}};
    endcase
    advance = ($urandom % 4) != 0;
  end

endmodule

module tb_rr_arb;

  localparam WATCHDOG_CYCLES = 50000;
  localparam HARNESSES = 4;

  reg            clk = 1'b0;
  reg            rst_n = 1'b0;
  integer        cycles = 0;
  integer        seed;
  integer        index;
  integer        total_errors;
  wire    [31:0] errors       [0:HARNESSES-1];
  wire    [31:0] uses         [0:HARNESSES-1];

  rr_arb_harness #(
      .N(1)
  ) u_one (
      .clk   (clk),
      .rst_n (rst_n),
      .errors(errors[0]),
      .uses  (uses[0])
  );

  rr_arb_harness #(
      .N(3)
  ) u_three (
      .clk   (clk),
      .rst_n (rst_n),
      .errors(errors[1]),
      .uses  (uses[1])
  );

  rr_arb_harness #(
      .N(4)
  ) u_four (
      .clk   (clk),
      .rst_n (rst_n),
      .errors(errors[2]),
      .uses  (uses[2])
  );

  rr_arb_harness #(
      .N(16)
  ) u_sixteen (
      .clk   (clk),
      .rst_n (rst_n),
      .errors(errors[3]),
      .uses  (uses[3])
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

  initial begin
    seed = 16;
    index = $urandom(seed);
    total_errors = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (8000) @(posedge clk);

    // reset in mid-traffic
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (8000) @(posedge clk);

    for (index = 0; index < HARNESSES; index = index + 1) begin
      total_errors = total_errors + errors[index];
      if (uses[index] < 5000) begin
        total_errors = total_errors + 1;
        $display("FAIL harness %0d made only %0d uses", index, uses[index]);
      end
    end
    if (total_errors == 0) $display("PASS rr_arb");
    else $display("FAIL rr_arb %0d errors", total_errors);
    $finish;
  end

endmodule
