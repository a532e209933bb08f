// FIFO in register and RAM forms against a scoreboard, with backpressure and reset under traffic.

module fifo_harness #(
    parameter WIDTH = 16,
    parameter DEPTH = 5,
    parameter FLOP_MAX_BITS = 4096
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 1:0] mode,
    output reg  [31:0] errors,
    output reg  [31:0] pops,
    output reg         saw_full,
    output reg         saw_empty_after_full
);

  localparam COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam MODE_RANDOM = 2'd0;
  localparam MODE_STREAM = 2'd1;
  localparam MODE_FILL = 2'd2;
  localparam MODE_DRAIN = 2'd3;
  localparam SCOREBOARD = 1024;

  reg                       s_valid;
  wire                      s_ready;
  reg     [      WIDTH-1:0] s_data;
  wire                      m_valid;
  reg                       m_ready;
  wire    [      WIDTH-1:0] m_data;
  wire    [COUNT_WIDTH-1:0] count;

  reg     [      WIDTH-1:0] queue        [0:SCOREBOARD-1];
  integer                   head;
  integer                   tail;
  integer                   reset_cycles;

  lmf_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .FLOP_MAX_BITS(FLOP_MAX_BITS)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
  );

  function automatic [WIDTH-1:0] random_word(input integer unused);
    integer word;
    begin
      random_word = {WIDTH{1'b0}};
      for (word = 0; word < (WIDTH + 31) / 32; word = word + 1)
      random_word = (random_word << 32) | $urandom;
    end
  endfunction

  initial begin
    s_valid = 1'b0;
    s_data = {WIDTH{1'b0}};
    m_ready = 1'b0;
    errors = 0;
    pops = 0;
    head = 0;
    tail = 0;
    reset_cycles = 0;
    saw_full = 1'b0;
    saw_empty_after_full = 1'b0;
  end

  // SCOREBOARD AND CHECKS
  // Handshakes are sampled at the edge with the values seen before it, and new stimulus is
  // driven with nonblocking assignments after it.
  always @(posedge clk) begin
    if (!rst_n) begin
      head = 0;
      tail = 0;
      reset_cycles = reset_cycles + 1;
      if (reset_cycles > 1 && (s_ready || m_valid || count != 0)) begin
        errors = errors + 1;
        $display("FAIL fifo %0dx%0d busy in reset", WIDTH, DEPTH);
      end
    end else begin
      reset_cycles = 0;
      if (count != tail - head) begin
        errors = errors + 1;
        if (errors < 10)
          $display("FAIL fifo %0dx%0d count %0d expected %0d", WIDTH, DEPTH, count, tail - head);
      end
      if (m_valid && m_ready) begin
        if (head == tail) begin
          errors = errors + 1;
          $display("FAIL fifo %0dx%0d pop from empty scoreboard", WIDTH, DEPTH);
        end else begin
          if (m_data !== queue[head%SCOREBOARD]) begin
            errors = errors + 1;
            if (errors < 10)
              $display(
                  "FAIL fifo %0dx%0d data %h expected %h",
                  WIDTH,
                  DEPTH,
                  m_data,
                  queue[head%SCOREBOARD]
              );
          end
          head = head + 1;
        end
        pops = pops + 1;
      end
      if (s_valid && s_ready) begin
        queue[tail%SCOREBOARD] = s_data;
        tail = tail + 1;
      end
      if (tail - head > DEPTH) begin
        errors = errors + 1;
        $display("FAIL fifo %0dx%0d holds more than its depth", WIDTH, DEPTH);
      end
      if (tail - head == DEPTH) saw_full <= 1'b1;
      if (saw_full && tail == head) saw_empty_after_full <= 1'b1;
    end

    // STIMULUS
    // A held transfer keeps its data until accepted.
    if (!(s_valid && !s_ready) || !rst_n) begin
      case (mode)
        MODE_STREAM: s_valid <= 1'b1;
        MODE_FILL: s_valid <= 1'b1;
        MODE_DRAIN: s_valid <= 1'b0;
        default: s_valid <= ($urandom % 3) != 0;
      endcase
      s_data <= random_word(0);
    end
    case (mode)
      MODE_STREAM: m_ready <= 1'b1;
      MODE_FILL: m_ready <= 1'b0;
      MODE_DRAIN: m_ready <= 1'b1;
      default: m_ready <= ($urandom % 3) != 0;
    endcase
  end

endmodule

module tb_fifo;

  localparam WATCHDOG_CYCLES = 100000;
  localparam HARNESSES = 4;
  localparam STREAM_CYCLES = 400;
  localparam MODE_RANDOM = 2'd0;
  localparam MODE_STREAM = 2'd1;
  localparam MODE_FILL = 2'd2;
  localparam MODE_DRAIN = 2'd3;

  reg                     clk = 1'b0;
  reg                     rst_n = 1'b0;
  reg     [          1:0] mode = MODE_RANDOM;
  integer                 cycles = 0;
  integer                 seed;
  integer                 index;
  integer                 total_errors;
  integer                 pops_before;
  wire    [         31:0] errors             [0:HARNESSES-1];
  wire    [         31:0] pops               [0:HARNESSES-1];
  wire    [HARNESSES-1:0] saw_full;
  wire    [HARNESSES-1:0] saw_empty;

  // SHAPES
  fifo_harness #(
      .WIDTH(16),
      .DEPTH(5)
  ) u_flops (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mode                (mode),
      .errors              (errors[0]),
      .pops                (pops[0]),
      .saw_full            (saw_full[0]),
      .saw_empty_after_full(saw_empty[0])
  );

  fifo_harness #(
      .WIDTH(8),
      .DEPTH(1)
  ) u_single (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mode                (mode),
      .errors              (errors[1]),
      .pops                (pops[1]),
      .saw_full            (saw_full[1]),
      .saw_empty_after_full(saw_empty[1])
  );

  fifo_harness #(
      .WIDTH(12),
      .DEPTH(6),
      .FLOP_MAX_BITS(0)
  ) u_ram_flops (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mode                (mode),
      .errors              (errors[2]),
      .pops                (pops[2]),
      .saw_full            (saw_full[2]),
      .saw_empty_after_full(saw_empty[2])
  );

  fifo_harness #(
      .WIDTH(64),
      .DEPTH(100)
  ) u_ram_macros (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mode                (mode),
      .errors              (errors[3]),
      .pops                (pops[3]),
      .saw_full            (saw_full[3]),
      .saw_empty_after_full(saw_empty[3])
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

  task automatic run_mode(input [1:0] next_mode, input integer length);
    begin
      mode <= next_mode;
      repeat (length) @(posedge clk);
    end
  endtask

  task automatic check_stream;
    begin
      // Full rate once the pipeline is primed, for every shape but the one-entry FIFO.
      mode <= MODE_STREAM;
      repeat (8) @(posedge clk);
      for (index = 0; index < HARNESSES; index = index + 1) begin
        if (index != 1) begin
          pops_before = pops[index];
          repeat (STREAM_CYCLES) @(posedge clk);
          if (pops[index] - pops_before < STREAM_CYCLES) begin
            total_errors = total_errors + 1;
            $display("FAIL harness %0d streamed %0d in %0d cycles", index,
                     pops[index] - pops_before, STREAM_CYCLES);
          end
        end
      end
    end
  endtask

  initial begin
    seed = 5;
    index = $urandom(seed);
    total_errors = 0;
    repeat (3) @(posedge clk);

    // Transfers are offered from the first cycle after reset.
    rst_n <= 1'b1;
    run_mode(MODE_RANDOM, 3000);
    run_mode(MODE_FILL, 150);
    run_mode(MODE_DRAIN, 150);
    check_stream;
    run_mode(MODE_RANDOM, 2000);

    // reset in mid-traffic, then again from full
    rst_n <= 1'b0;
    run_mode(MODE_RANDOM, 3);
    rst_n <= 1'b1;
    run_mode(MODE_RANDOM, 2000);
    run_mode(MODE_FILL, 150);
    rst_n <= 1'b0;
    run_mode(MODE_FILL, 1);
    rst_n <= 1'b1;
    run_mode(MODE_RANDOM, 2000);
    run_mode(MODE_DRAIN, 150);

    for (index = 0; index < HARNESSES; index = index + 1) begin
      total_errors = total_errors + errors[index];
      if (!saw_full[index] || !saw_empty[index]) begin
        total_errors = total_errors + 1;
        $display("FAIL harness %0d never went full and back to empty", index);
      end
      if (pops[index] < 1000) begin
        total_errors = total_errors + 1;
        $display("FAIL harness %0d moved only %0d words", index, pops[index]);
      end
    end
    if (total_errors == 0) $display("PASS fifo");
    else $display("FAIL fifo %0d errors", total_errors);
    $finish;
  end

endmodule
