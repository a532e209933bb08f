// Skid buffer against a scoreboard, with backpressure, full-rate streaming and reset under traffic.
module tb_skid;

  localparam WATCHDOG_CYCLES = 50000;
  localparam WIDTH = 24;
  localparam SCOREBOARD = 64;
  localparam STREAM_CYCLES = 500;
  localparam MODE_RANDOM = 0;
  localparam MODE_STREAM = 1;
  localparam MODE_STALL = 2;

  reg                 clk = 1'b0;
  reg                 rst_n = 1'b0;
  integer             cycles = 0;
  integer             seed;
  integer             errors = 0;
  integer             pops = 0;
  integer             pops_before;
  integer             head = 0;
  integer             tail = 0;
  integer             mode = MODE_RANDOM;
  integer             reset_cycles = 0;
  reg                 ready_before;

  reg                 s_valid = 1'b0;
  wire                s_ready;
  reg     [WIDTH-1:0] s_data = {WIDTH{1'b0}};
  wire                m_valid;
  reg                 m_ready = 1'b0;
  wire    [WIDTH-1:0] m_data;
  reg     [WIDTH-1:0] queue                  [0:SCOREBOARD-1];

  lmf_skid #(
      .WIDTH(WIDTH)
  ) u_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data)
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

  // SCOREBOARD
  always @(posedge clk) begin
    if (!rst_n) begin
      head = 0;
      tail = 0;
      reset_cycles = reset_cycles + 1;
      if (reset_cycles > 1 && (s_ready || m_valid)) begin
        errors = errors + 1;
        $display("FAIL skid busy in reset");
      end
    end else begin
      reset_cycles = 0;
      if (m_valid && m_ready) begin
        if (head == tail || m_data !== queue[head%SCOREBOARD]) begin
          errors = errors + 1;
          if (errors < 10)
            $display("FAIL skid data %h expected %h", m_data, queue[head%SCOREBOARD]);
        end
        head = head + 1;
        pops = pops + 1;
      end
      if (s_valid && s_ready) begin
        queue[tail%SCOREBOARD] = s_data;
        tail = tail + 1;
      end
      if (tail - head > 2) begin
        errors = errors + 1;
        $display("FAIL skid holds %0d words", tail - head);
      end
    end

    // stimulus, holding an offered word until it is taken
    if (!(s_valid && !s_ready) || !rst_n) begin
      s_valid <= (mode == MODE_RANDOM) ? (($urandom % 4) != 0) : 1'b1;
      s_data  <= $urandom;
    end
    case (mode)
      MODE_STREAM: m_ready <= 1'b1;
      MODE_STALL: m_ready <= 1'b0;
      default: m_ready <= ($urandom % 3) != 0;
    endcase
  end

  // REGISTERED READY
  // Ready must not move when m_ready changes in the middle of a cycle.
  always @(negedge clk) begin
    ready_before = s_ready;
    m_ready = ~m_ready;
    #1;
    if (s_ready !== ready_before) begin
      errors = errors + 1;
      $display("FAIL skid ready follows m_ready combinationally");
    end
    m_ready = ~m_ready;
  end

  initial begin
    seed = 2;
    pops_before = $urandom(seed);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5000) @(posedge clk);

    mode = MODE_STALL;
    repeat (20) @(posedge clk);
    mode = MODE_STREAM;
    repeat (10) @(posedge clk);
    pops_before = pops;
    repeat (STREAM_CYCLES) @(posedge clk);
    if (pops - pops_before < STREAM_CYCLES) begin
      errors = errors + 1;
      $display("FAIL skid streamed %0d in %0d cycles", pops - pops_before, STREAM_CYCLES);
    end

    // reset in mid-traffic and from full
    mode = MODE_RANDOM;
    repeat (100) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3000) @(posedge clk);
    mode = MODE_STALL;
    repeat (10) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    mode = MODE_RANDOM;
    repeat (3000) @(posedge clk);

    if (pops < 5000) begin
      errors = errors + 1;
      $display("FAIL skid moved only %0d words", pops);
    end
    if (errors == 0) $display("PASS skid");
    else $display("FAIL skid %0d errors", errors);
    $finish;
  end

endmodule
