// Radix-2 and radix-4 butterflies against testbench arithmetic, round trips and sampled faults.
module tb_bfly;

  localparam META_WIDTH = 16;
  localparam HISTORY = 64;
  localparam PRIMES = 7;
  localparam ROUND_TRIPS = 200;
  // Icarus runs this design about twenty times slower than Verilator, so it gets a shorter run.
`ifdef VERILATOR
  localparam RANDOM_OPS = 6000;
  localparam SAMPLES_PER_UNIT = 50;
`else
  localparam RANDOM_OPS = 1500;
  localparam SAMPLES_PER_UNIT = 6;
`endif
  localparam FIRST_LAYER_UNITS = 6;  // the sixth is the input register
  localparam SECOND_LAYER_UNITS = 5;
  localparam R4_UNITS = 2 * FIRST_LAYER_UNITS + 2 * SECOND_LAYER_UNITS;
  localparam WATCHDOG_CYCLES = 400000;
  localparam MODE_FORWARD = 1'b0;
  localparam MODE_INVERSE = 1'b1;
  localparam [META_WIDTH-1:0] BUBBLE_META = {META_WIDTH{1'b1}};

  // DUT 0 is radix-2 as the NTT unit builds it, DUT 1 radix-2 with an input register and two
  // adder stages, DUT 2 radix-4
  localparam DUTS = 3;
  localparam R4 = 2;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg hold_reset = 1'b1;
  reg in_valid = 1'b0;
  reg in_mode = MODE_FORWARD;
  reg [31:0] in_q = 32'd0;
  reg [31:0] in_qinv = 32'd0;
  reg [META_WIDTH-1:0] in_meta = BUBBLE_META;
  reg [31:0] r2_a = 32'd0;
  reg [31:0] r2_b = 32'd0;
  reg [31:0] r2_w = 32'd0;
  reg [31:0] r4_x[0:3];
  reg [31:0] r4_t[0:2];
  integer upset_r2 = 0;
  integer upset_unit = 0;
  integer upset_point = 0;

  wire out_valid[0:DUTS-1];
  wire [31:0] out_word[0:DUTS-1][0:3];
  wire [6:0] out_res[0:DUTS-1][0:3];
  wire [META_WIDTH-1:0] out_meta[0:DUTS-1];
  wire out_err[0:DUTS-1];

  integer latency[0:DUTS-1];
  integer words[0:DUTS-1];

  integer cycles = 0;
  integer steps = 0;
  integer errors = 0;
  integer checked = 0;
  integer seed;

  reg history_valid[0:HISTORY-1];
  reg [META_WIDTH-1:0] history_meta[0:HISTORY-1];
  reg [31:0] history_word[0:HISTORY-1][0:DUTS-1][0:3];

  reg campaign = 1'b0;
  reg window_open = 1'b0;
  reg window_err;
  reg window_residue;
  reg window_silent;
  integer window_end;
  integer injected = 0;
  integer detected = 0;
  integer residue_caught = 0;
  integer masked = 0;
  integer silent = 0;

  reg [31:0] primes[0:PRIMES-1];
  reg [31:0] q_inverse[0:PRIMES-1];
  reg [META_WIDTH-1:0] next_id = 0;

  // round trip captures, by meta
  reg capture = 1'b0;
  reg [31:0] captured[0:ROUND_TRIPS-1][0:DUTS-1][0:3];

  // DUTS
  lmf_bfly_r2 #(
      .ADD_STAGES(1),
      .META_WIDTH(META_WIDTH)
  ) u_r2_1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_mode  (in_mode),
      .in_a     (r2_a),
      .in_a_res (res127(r2_a)),
      .in_b     (r2_b),
      .in_b_res (res127(r2_b)),
      .in_w     (r2_w),
      .in_w_res (res127(r2_w)),
      .in_q     (in_q),
      .in_qinv  (in_qinv),
      .in_meta  (in_meta),
      .out_valid(out_valid[0]),
      .out_x    (out_word[0][0]),
      .out_x_res(out_res[0][0]),
      .out_y    (out_word[0][1]),
      .out_y_res(out_res[0][1]),
      .out_meta (out_meta[0]),
      .out_err  (out_err[0])
  );

  lmf_bfly_r2 #(
      .INPUT_STAGES(1),
      .ADD_STAGES  (2),
      .META_WIDTH  (META_WIDTH)
  ) u_r2_2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_mode  (in_mode),
      .in_a     (r2_a),
      .in_a_res (res127(r2_a)),
      .in_b     (r2_b),
      .in_b_res (res127(r2_b)),
      .in_w     (r2_w),
      .in_w_res (res127(r2_w)),
      .in_q     (in_q),
      .in_qinv  (in_qinv),
      .in_meta  (in_meta),
      .out_valid(out_valid[1]),
      .out_x    (out_word[1][0]),
      .out_x_res(out_res[1][0]),
      .out_y    (out_word[1][1]),
      .out_y_res(out_res[1][1]),
      .out_meta (out_meta[1]),
      .out_err  (out_err[1])
  );

  lmf_bfly_r4 #(
      .ADD_STAGES(2),
      .META_WIDTH(META_WIDTH)
  ) u_r4 (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_mode   (in_mode),
      .in_x0     (r4_x[0]),
      .in_x0_res (res127(r4_x[0])),
      .in_x1     (r4_x[1]),
      .in_x1_res (res127(r4_x[1])),
      .in_x2     (r4_x[2]),
      .in_x2_res (res127(r4_x[2])),
      .in_x3     (r4_x[3]),
      .in_x3_res (res127(r4_x[3])),
      .in_t0     (r4_t[0]),
      .in_t0_res (res127(r4_t[0])),
      .in_t1     (r4_t[1]),
      .in_t1_res (res127(r4_t[1])),
      .in_t2     (r4_t[2]),
      .in_t2_res (res127(r4_t[2])),
      .in_q      (in_q),
      .in_qinv   (in_qinv),
      .in_meta   (in_meta),
      .out_valid (out_valid[R4]),
      .out_z0    (out_word[R4][0]),
      .out_z0_res(out_res[R4][0]),
      .out_z1    (out_word[R4][1]),
      .out_z1_res(out_res[R4][1]),
      .out_z2    (out_word[R4][2]),
      .out_z2_res(out_res[R4][2]),
      .out_z3    (out_word[R4][3]),
      .out_z3_res(out_res[R4][3]),
      .out_meta  (out_meta[R4]),
      .out_err   (out_err[R4])
  );

  // UPSETS
  `define UPSET_R2_INPUT
  `define UPSET_R2 u_r4.u_first_a
  `define UPSET_R2_META 120
  if (1) begin : g_upset_first_a
    `include "lmf_bfly_r2_upset.svh"
  end
  `undef UPSET_R2_META
  `undef UPSET_R2
  `define UPSET_R2 u_r4.u_first_b
  `define UPSET_R2_META 39
  if (1) begin : g_upset_first_b
    `include "lmf_bfly_r2_upset.svh"
  end
  `undef UPSET_R2_META
  `undef UPSET_R2
  `undef UPSET_R2_INPUT
  `define UPSET_R2 u_r4.u_second_a
  `define UPSET_R2_META 18
  if (1) begin : g_upset_second_a
    `include "lmf_bfly_r2_upset.svh"
  end
  `undef UPSET_R2_META
  `undef UPSET_R2
  `define UPSET_R2 u_r4.u_second_b
  `define UPSET_R2_META 1
  if (1) begin : g_upset_second_b
    `include "lmf_bfly_r2_upset.svh"
  end
  `undef UPSET_R2_META
  `undef UPSET_R2

  // Units within each radix-2 butterfly: add first, subtract first, multiplier, add second,
  // subtract second, input register.
  function automatic integer r2_upset_points(input integer r2, input integer unit);
    case (r2 * 8 + unit)
      0: r2_upset_points = g_upset_first_a.g_add_first.UPSET_POINTS;
      1: r2_upset_points = g_upset_first_a.g_sub_first.UPSET_POINTS;
      2: r2_upset_points = g_upset_first_a.g_mul.UPSET_POINTS;
      3: r2_upset_points = g_upset_first_a.g_add_second.UPSET_POINTS;
      4: r2_upset_points = g_upset_first_a.g_sub_second.UPSET_POINTS;
      5: r2_upset_points = g_upset_first_a.UPSET_IN_POINTS;
      8: r2_upset_points = g_upset_first_b.g_add_first.UPSET_POINTS;
      9: r2_upset_points = g_upset_first_b.g_sub_first.UPSET_POINTS;
      10: r2_upset_points = g_upset_first_b.g_mul.UPSET_POINTS;
      11: r2_upset_points = g_upset_first_b.g_add_second.UPSET_POINTS;
      12: r2_upset_points = g_upset_first_b.g_sub_second.UPSET_POINTS;
      13: r2_upset_points = g_upset_first_b.UPSET_IN_POINTS;
      16: r2_upset_points = g_upset_second_a.g_add_first.UPSET_POINTS;
      17: r2_upset_points = g_upset_second_a.g_sub_first.UPSET_POINTS;
      18: r2_upset_points = g_upset_second_a.g_mul.UPSET_POINTS;
      19: r2_upset_points = g_upset_second_a.g_add_second.UPSET_POINTS;
      20: r2_upset_points = g_upset_second_a.g_sub_second.UPSET_POINTS;
      24: r2_upset_points = g_upset_second_b.g_add_first.UPSET_POINTS;
      25: r2_upset_points = g_upset_second_b.g_sub_first.UPSET_POINTS;
      26: r2_upset_points = g_upset_second_b.g_mul.UPSET_POINTS;
      27: r2_upset_points = g_upset_second_b.g_add_second.UPSET_POINTS;
      28: r2_upset_points = g_upset_second_b.g_sub_second.UPSET_POINTS;
      default: r2_upset_points = 0;
    endcase
  endfunction

  task automatic r2_upset(input integer r2, input integer unit, input integer point);
    begin
`ifdef LMF_SVA
      u_r4.u_lmf_bfly_r4_chk.upsets = u_r4.u_lmf_bfly_r4_chk.upsets + 1;
`endif
      case (r2)
        0: g_upset_first_a.upset_note();
        1: g_upset_first_b.upset_note();
        2: g_upset_second_a.upset_note();
        default: g_upset_second_b.upset_note();
      endcase
      case (r2 * 8 + unit)
        0: g_upset_first_a.g_add_first.upset(point, 1'b0);
        1: g_upset_first_a.g_sub_first.upset(point, 1'b0);
        2: g_upset_first_a.g_mul.upset(point, 1'b0);
        3: g_upset_first_a.g_add_second.upset(point, 1'b0);
        4: g_upset_first_a.g_sub_second.upset(point, 1'b0);
        5: g_upset_first_a.upset_input(point);
        8: g_upset_first_b.g_add_first.upset(point, 1'b0);
        9: g_upset_first_b.g_sub_first.upset(point, 1'b0);
        10: g_upset_first_b.g_mul.upset(point, 1'b0);
        11: g_upset_first_b.g_add_second.upset(point, 1'b0);
        12: g_upset_first_b.g_sub_second.upset(point, 1'b0);
        13: g_upset_first_b.upset_input(point);
        16: g_upset_second_a.g_add_first.upset(point, 1'b0);
        17: g_upset_second_a.g_sub_first.upset(point, 1'b0);
        18: g_upset_second_a.g_mul.upset(point, 1'b0);
        19: g_upset_second_a.g_add_second.upset(point, 1'b0);
        20: g_upset_second_a.g_sub_second.upset(point, 1'b0);
        24: g_upset_second_b.g_add_first.upset(point, 1'b0);
        25: g_upset_second_b.g_sub_first.upset(point, 1'b0);
        26: g_upset_second_b.g_mul.upset(point, 1'b0);
        27: g_upset_second_b.g_add_second.upset(point, 1'b0);
        default: g_upset_second_b.g_sub_second.upset(point, 1'b0);
      endcase
    end
  endtask

  // CLOCK AND WATCHDOG
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog after %0d cycles", cycles);
      $finish;
    end
  end

  // REFERENCE ARITHMETIC
  function automatic [6:0] res127(input [31:0] value);
    res127 = value % 127;
  endfunction

  function automatic [31:0] mul_mod(input [31:0] a, input [31:0] b, input [31:0] q);
    mul_mod = ({32'd0, a} * {32'd0, b}) % {32'd0, q};
  endfunction

  function automatic [31:0] add_mod(input [31:0] a, input [31:0] b, input [31:0] q);
    add_mod = ({32'd0, a} + {32'd0, b}) % {32'd0, q};
  endfunction

  function automatic [31:0] sub_mod(input [31:0] a, input [31:0] b, input [31:0] q);
    sub_mod = ({32'd0, a} + {32'd0, q} - {32'd0, b}) % {32'd0, q};
  endfunction

  function automatic [31:0] montgomery_form(input [31:0] w, input [31:0] q);
    montgomery_form = {w, 32'd0} % {32'd0, q};
  endfunction

  // w^(q-2) mod q
  function automatic [31:0] inverse_mod(input [31:0] w, input [31:0] q);
    reg [31:0] exponent;
    reg [31:0] base;
    reg [31:0] power;
    begin
      exponent = q - 2;
      base = w;
      power = 32'd1;
      while (exponent != 0) begin
        if (exponent[0]) power = mul_mod(power, base, q);
        base = mul_mod(base, base, q);
        exponent = exponent >> 1;
      end
      inverse_mod = power;
    end
  endfunction

  function automatic [31:0] find_q_inverse(input [31:0] q);
    reg [31:0] x;
    integer index;
    begin
      x = q;
      for (index = 0; index < 4; index = index + 1) x = x * (32'd2 - q * x);
      find_q_inverse = -x;
    end
  endfunction

  // plain twiddle w, not Montgomery form
  task automatic butterfly(input mode, input [31:0] a, input [31:0] b, input [31:0] w,
                           input [31:0] q, output [31:0] x, output [31:0] y);
    reg [31:0] product;
    begin
      if (mode == MODE_FORWARD) begin
        product = mul_mod(b, w, q);
        x = add_mod(a, product, q);
        y = sub_mod(a, product, q);
      end else begin
        x = add_mod(a, b, q);
        y = mul_mod(sub_mod(a, b, q), w, q);
      end
    end
  endtask

  task automatic radix4(input mode, input [31:0] x0, input [31:0] x1, input [31:0] x2,
                        input [31:0] x3, input [31:0] t0, input [31:0] t1, input [31:0] t2,
                        input [31:0] q, output [31:0] z0, output [31:0] z1, output [31:0] z2,
                        output [31:0] z3);
    reg [31:0] y0, y1, y2, y3;
    begin
      if (mode == MODE_FORWARD) begin
        butterfly(mode, x0, x2, t0, q, y0, y2);
        butterfly(mode, x1, x3, t0, q, y1, y3);
        butterfly(mode, y0, y1, t1, q, z0, z1);
        butterfly(mode, y2, y3, t2, q, z2, z3);
      end else begin
        butterfly(mode, x0, x1, t1, q, y0, y1);
        butterfly(mode, x2, x3, t2, q, y2, y3);
        butterfly(mode, y0, y2, t0, q, z0, z2);
        butterfly(mode, y1, y3, t0, q, z1, z3);
      end
    end
  endtask

  // ONE CYCLE
  task automatic check_dut(input integer dut);
    integer slot;
    integer word;
    reg expect_valid;
    reg wrong;
    reg residue_wrong;
    begin
      slot = (steps - latency[dut] + HISTORY) % HISTORY;
      expect_valid = (steps >= latency[dut]) && history_valid[slot];
      wrong = (out_valid[dut] !== expect_valid);
      residue_wrong = 1'b0;
      if (out_valid[dut]) begin
        if (out_meta[dut] !== history_meta[slot]) wrong = 1'b1;
        for (word = 0; word < words[dut]; word = word + 1) begin
          if (out_word[dut][word] !== history_word[slot][dut][word]
              || out_res[dut][word] !== res127(
                  history_word[slot][dut][word]
              ))
            wrong = 1'b1;
          if (out_res[dut][word] !== res127(out_word[dut][word])) residue_wrong = 1'b1;
          if (capture && !wrong && out_meta[dut] < ROUND_TRIPS)
            captured[out_meta[dut]][dut][word] = out_word[dut][word];
        end
      end
      if (campaign && window_open && dut == R4) begin
        if (out_valid[dut] && out_err[dut]) window_err = 1'b1;
        else if (wrong && residue_wrong) window_residue = 1'b1;
        else if (wrong) window_silent = 1'b1;
      end else if (wrong || (out_valid[dut] && out_err[dut] !== 1'b0)) begin
        errors = errors + 1;
        if (errors < 10)
          $display(
              "FAIL step %0d dut %0d valid %b/%b meta %h/%h err %b word0 %h/%h",
              steps,
              dut,
              out_valid[dut],
              expect_valid,
              out_meta[dut],
              history_meta[slot],
              out_err[dut],
              out_word[dut][0],
              history_word[slot][dut][0]
          );
      end
      if (out_valid[dut] && !wrong) checked = checked + 1;
    end
  endtask

  task automatic close_window;
    begin
      window_open = 1'b0;
      if (window_silent) begin
        silent = silent + 1;
        errors = errors + 1;
        $display("FAIL silent corruption, radix-2 %0d unit %0d upset point %0d", upset_r2,
                 upset_unit, upset_point);
      end else if (window_err) detected = detected + 1;
      else if (window_residue) residue_caught = residue_caught + 1;
      else masked = masked + 1;
    end
  endtask

  // Drives one word for every DUT. Twiddles are plain values here and go to the DUTs in
  // Montgomery form. Expected words are given by the caller.
  task automatic step(input valid, input mode, input integer prime, input [31:0] a, input [31:0] b,
                      input [31:0] w, input [31:0] x0, input [31:0] x1, input [31:0] x2,
                      input [31:0] x3, input [31:0] t0, input [31:0] t1, input [31:0] t2,
                      input [31:0] expect_r2_x, input [31:0] expect_r2_y, input [31:0] expect_z0,
                      input [31:0] expect_z1, input [31:0] expect_z2, input [31:0] expect_z3);
    integer slot;
    integer dut;
    reg [31:0] q;
    begin
      @(negedge clk);
      for (dut = 0; dut < DUTS; dut = dut + 1) check_dut(dut);
      if (campaign && window_open && steps == window_end) close_window();
      if (hold_reset) for (slot = 0; slot < HISTORY; slot = slot + 1) history_valid[slot] = 1'b0;
      slot = steps % HISTORY;
      q = primes[prime];
      rst_n = !hold_reset;
      in_valid = valid;
      in_mode = mode;
      in_q = q;
      in_qinv = q_inverse[prime];
      in_meta = valid ? next_id : BUBBLE_META;
      r2_a = a;
      r2_b = b;
      r2_w = montgomery_form(w, q);
      r4_x[0] = x0;
      r4_x[1] = x1;
      r4_x[2] = x2;
      r4_x[3] = x3;
      r4_t[0] = montgomery_form(t0, q);
      r4_t[1] = montgomery_form(t1, q);
      r4_t[2] = montgomery_form(t2, q);
      history_valid[slot] = valid && !hold_reset;
      history_meta[slot] = in_meta;
      for (dut = 0; dut < 2; dut = dut + 1) begin
        history_word[slot][dut][0] = expect_r2_x;
        history_word[slot][dut][1] = expect_r2_y;
      end
      history_word[slot][R4][0] = expect_z0;
      history_word[slot][R4][1] = expect_z1;
      history_word[slot][R4][2] = expect_z2;
      history_word[slot][R4][3] = expect_z3;
      if (valid) next_id = (next_id + 1) % BUBBLE_META;
      steps = steps + 1;
    end
  endtask

  task automatic random_step(input integer valid_percent);
    integer prime;
    reg mode;
    reg [31:0] q;
    reg [31:0] a, b, w, x0, x1, x2, x3, t0, t1, t2;
    reg [31:0] r2_x, r2_y, z0, z1, z2, z3;
    begin
      prime = $urandom % PRIMES;
      q = primes[prime];
      mode = $urandom % 2;
      a = $urandom % q;
      b = ($urandom % 8 == 0) ? q - 1 : $urandom % q;
      w = $urandom % q;
      x0 = $urandom % q;
      x1 = $urandom % q;
      x2 = ($urandom % 8 == 0) ? 32'd0 : $urandom % q;
      x3 = ($urandom % 8 == 0) ? q - 1 : $urandom % q;
      t0 = $urandom % q;
      t1 = $urandom % q;
      t2 = $urandom % q;
      butterfly(mode, a, b, w, q, r2_x, r2_y);
      radix4(mode, x0, x1, x2, x3, t0, t1, t2, q, z0, z1, z2, z3);
      step(($urandom % 100) < valid_percent, mode, prime, a, b, w, x0, x1, x2, x3, t0, t1, t2, r2_x,
           r2_y, z0, z1, z2, z3);
    end
  endtask

  task automatic bubble;
    begin
      step(1'b0, MODE_FORWARD, 0, 32'd0, 32'd0, 32'd0, 32'd0, 32'd0, 32'd0, 32'd0, 32'd0, 32'd0,
           32'd0, 32'd0, 32'd0, 32'd0, 32'd0, 32'd0, 32'd0);
    end
  endtask

  task automatic drain;
    integer index;
    begin
      for (index = 0; index < latency[R4] + 2; index = index + 1) bubble();
    end
  endtask

  // ROUND TRIP
  // A forward pass with twiddles w (t0, t1, t2), then an inverse pass over the captured outputs
  // with their inverses, must return 2 x for radix-2 and 4 x for radix-4.
  reg [31:0] trip_word[0:ROUND_TRIPS-1][0:5];
  reg [31:0] trip_twiddle[0:ROUND_TRIPS-1][0:3];
  integer trip_prime[0:ROUND_TRIPS-1];

  task automatic round_trip;
    integer index;
    integer prime;
    reg [31:0] q;
    reg [31:0] r2_x, r2_y, z0, z1, z2, z3;
    begin
      next_id = 0;
      capture = 1'b1;
      for (index = 0; index < ROUND_TRIPS; index = index + 1) begin
        prime = index % PRIMES;
        q = primes[prime];
        trip_prime[index] = prime;
        trip_word[index][0] = $urandom % q;
        trip_word[index][1] = $urandom % q;
        trip_word[index][2] = $urandom % q;
        trip_word[index][3] = $urandom % q;
        trip_word[index][4] = $urandom % q;
        trip_word[index][5] = $urandom % q;
        trip_twiddle[index][0] = 1 + $urandom % (q - 1);
        trip_twiddle[index][1] = 1 + $urandom % (q - 1);
        trip_twiddle[index][2] = 1 + $urandom % (q - 1);
        trip_twiddle[index][3] = 1 + $urandom % (q - 1);
        butterfly(MODE_FORWARD, trip_word[index][0], trip_word[index][1], trip_twiddle[index][0], q,
                  r2_x, r2_y);
        radix4(MODE_FORWARD, trip_word[index][2], trip_word[index][3], trip_word[index][4],
               trip_word[index][5], trip_twiddle[index][1], trip_twiddle[index][2],
               trip_twiddle[index][3], q, z0, z1, z2, z3);
        step(1'b1, MODE_FORWARD, prime, trip_word[index][0], trip_word[index][1],
             trip_twiddle[index][0], trip_word[index][2], trip_word[index][3], trip_word[index][4],
             trip_word[index][5], trip_twiddle[index][1], trip_twiddle[index][2],
             trip_twiddle[index][3], r2_x, r2_y, z0, z1, z2, z3);
      end
      drain();
      capture = 1'b0;
      next_id = 0;
      for (index = 0; index < ROUND_TRIPS; index = index + 1) begin
        prime = trip_prime[index];
        q = primes[prime];
        step(1'b1, MODE_INVERSE, prime, captured[index][0][0], captured[index][0][1], inverse_mod(
             trip_twiddle[index][0], q), captured[index][R4][0], captured[index][R4][1],
             captured[index][R4][2], captured[index][R4][3], inverse_mod(trip_twiddle[index][1], q),
             inverse_mod(trip_twiddle[index][2], q), inverse_mod(trip_twiddle[index][3], q),
             mul_mod(2, trip_word[index][0], q), mul_mod(2, trip_word[index][1], q), mul_mod(
             4, trip_word[index][2], q), mul_mod(4, trip_word[index][3], q), mul_mod(
             4, trip_word[index][4], q), mul_mod(4, trip_word[index][5], q));
      end
      drain();
    end
  endtask

  // STIMULUS
  integer prime;
  integer index;
  integer unit;
  integer sample;

  initial begin
    seed = 20261220;
    index = $urandom(seed);
    primes[0] = 32'd1048583;
    primes[1] = 32'd1179649;
    primes[2] = 32'd1073872897;
    primes[3] = 32'd1074266113;
    primes[4] = 32'd2146959361;
    primes[5] = 32'd2147352577;
    primes[6] = 32'd2147483647;
    for (prime = 0; prime < PRIMES; prime = prime + 1)
    q_inverse[prime] = find_q_inverse(primes[prime]);
    latency[0] = 11;
    latency[1] = 14;
    latency[R4] = 27;
    words[0] = 2;
    words[1] = 2;
    words[R4] = 4;
    for (index = 0; index < HISTORY; index = index + 1) history_valid[index] = 1'b0;

    repeat (3) bubble();
    hold_reset = 1'b0;

    for (index = 0; index < RANDOM_OPS; index = index + 1) random_step(index < 2000 ? 100 : 75);
    drain();

    round_trip();
    $display("round trip: %0d radix-2 and radix-4 words returned to 2x and 4x", ROUND_TRIPS);

    // reset in mid-traffic, then a word in the first cycle after reset
    for (index = 0; index < 30; index = index + 1) random_step(100);
    hold_reset = 1'b1;
    for (index = 0; index < 3; index = index + 1) random_step(100);
    hold_reset = 1'b0;
    for (index = 0; index < 40; index = index + 1) random_step(100);
    drain();
    $display("functional: %0d outputs checked, %0d errors", checked, errors);

    // sampled faults in every unit of the radix-4 butterfly
    campaign = 1'b1;
    for (unit = 0; unit < R4_UNITS; unit = unit + 1) begin
      if (unit < 2 * FIRST_LAYER_UNITS) begin
        upset_r2   = unit / FIRST_LAYER_UNITS;
        upset_unit = unit % FIRST_LAYER_UNITS;
      end else begin
        upset_r2   = 2 + (unit - 2 * FIRST_LAYER_UNITS) / SECOND_LAYER_UNITS;
        upset_unit = (unit - 2 * FIRST_LAYER_UNITS) % SECOND_LAYER_UNITS;
      end
      for (sample = 0; sample < SAMPLES_PER_UNIT; sample = sample + 1) begin
        random_step(85);
        window_open = 1'b1;
        window_err = 1'b0;
        window_residue = 1'b0;
        window_silent = 1'b0;
        window_end = steps + latency[R4] + 1;
        upset_point = $urandom % r2_upset_points(upset_r2, upset_unit);
        r2_upset(upset_r2, upset_unit, upset_point);
        random_step(85);
        injected = injected + 1;
        for (index = 0; index < latency[R4] + 1; index = index + 1) random_step(85);
      end
    end
    drain();
    campaign = 1'b0;
    $display("campaign: injected %0d, detected %0d, masked %0d, silent %0d", injected,
             detected + residue_caught, masked, silent);
    $display("campaign: detected by err %0d, by the carried residue %0d", detected, residue_caught);

    if (errors == 0 && silent == 0) $display("PASS tb_bfly");
    else $display("FAIL tb_bfly: %0d errors", errors);
    $finish;
  end

endmodule
