// Multiplier lane against testbench Montgomery arithmetic, then a single-bit fault campaign.
module tb_modmul;

  localparam LATENCY = 9;
  localparam META_WIDTH = 16;
  localparam HISTORY = 64;
  localparam PRIMES = 7;
  localparam RANDOM_PER_PRIME = 3000;
  localparam CAMPAIGN_PASSES = 2;
  localparam WATCHDOG_CYCLES = 400000;
  localparam [META_WIDTH-1:0] BUBBLE_META = {META_WIDTH{1'b1}};

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg in_valid = 1'b0;
  reg [31:0] in_a = 32'd0;
  reg [6:0] in_a_res = 7'd0;
  reg [31:0] in_b = 32'd0;
  reg [6:0] in_b_res = 7'd0;
  reg [31:0] in_q = 32'd0;
  reg [31:0] in_qinv = 32'd0;
  reg [META_WIDTH-1:0] in_meta = BUBBLE_META;
  wire out_valid;
  wire [31:0] out_p;
  wire [6:0] out_p_res;
  wire [META_WIDTH-1:0] out_meta;
  wire out_err;

  integer cycles = 0;
  integer steps = 0;
  integer errors = 0;
  integer checked = 0;
  integer seed;

  // issue history, indexed by step
  reg history_valid[0:HISTORY-1];
  reg [META_WIDTH-1:0] history_meta[0:HISTORY-1];
  reg [31:0] history_p[0:HISTORY-1];

  // campaign state
  reg campaign = 1'b0;
  reg window_open = 1'b0;
  reg window_err;
  reg window_residue;
  reg window_silent;
  integer window_end;
  integer window_point;
  integer injected = 0;
  integer detected = 0;
  integer residue_caught = 0;
  integer masked = 0;
  integer silent = 0;
  integer stray = 0;

  reg [31:0] primes[0:PRIMES-1];
  reg [31:0] r_inverse[0:PRIMES-1];
  reg [31:0] q_inverse[0:PRIMES-1];
  reg [META_WIDTH-1:0] next_id = 0;
  reg hold_reset = 1'b1;

  // DUT
  lmf_modmul_lane #(
      .META_WIDTH(META_WIDTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_a     (in_a),
      .in_a_res (in_a_res),
      .in_b     (in_b),
      .in_b_res (in_b_res),
      .in_q     (in_q),
      .in_qinv  (in_qinv),
      .in_meta  (in_meta),
      .out_valid(out_valid),
      .out_p    (out_p),
      .out_p_res(out_p_res),
      .out_meta (out_meta),
      .out_err  (out_err)
  );

  // UPSETS
  `define UPSET_TARGET dut
  `define UPSET_META_WIDTH META_WIDTH
  `include "lmf_modmul_lane_upset.svh"
  `undef UPSET_TARGET
  `undef UPSET_META_WIDTH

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
  function automatic [6:0] res127(input [63:0] value);
    res127 = value % 127;
  endfunction

  // 2^-32 mod q as the 32nd power of 2^-1 = (q + 1) / 2
  function automatic [31:0] find_r_inverse(input [31:0] q);
    reg [63:0] half;
    reg [63:0] power;
    integer index;
    begin
      half  = ({32'd0, q} + 64'd1) >> 1;
      power = 64'd1;
      for (index = 0; index < 32; index = index + 1) power = (power * half) % q;
      find_r_inverse = power[31:0];
    end
  endfunction

  // -q^-1 mod 2^32 by Newton iteration from x = q, exact to 3, 6, 12, 24 and 48 bits
  function automatic [31:0] find_q_inverse(input [31:0] q);
    reg [31:0] x;
    integer index;
    begin
      x = q;
      for (index = 0; index < 4; index = index + 1) x = x * (32'd2 - q * x);
      find_q_inverse = -x;
    end
  endfunction

  function automatic [31:0] mont_ref(input [31:0] a, input [31:0] b, input integer prime);
    reg [63:0] product;
    begin
      product  = ({32'd0, a} * {32'd0, b}) % primes[prime];
      mont_ref = (product * r_inverse[prime]) % primes[prime];
    end
  endfunction

  // ONE CYCLE
  // Outputs are sampled and the next inputs driven at the falling edge. The word issued at step n
  // is expected at step n + LATENCY.
  task automatic check_outputs;
    integer slot;
    reg expect_valid;
    reg wrong;
    begin
      slot = (steps - LATENCY + HISTORY) % HISTORY;
      expect_valid = (steps >= LATENCY) && history_valid[slot];
      wrong = (out_valid !== expect_valid);
      if (!wrong && out_valid) begin
        wrong = (out_meta !== history_meta[slot]) || (out_p !== history_p[slot])
            || (out_p_res !== res127({32'd0, history_p[slot]}));
      end
      if (campaign && window_open) begin
        if (out_valid && out_err) window_err = 1'b1;
        else if (wrong && out_valid && out_p_res !== res127({32'd0, out_p})) window_residue = 1'b1;
        else if (wrong) window_silent = 1'b1;
      end else if (wrong || (out_valid && out_err !== 1'b0)) begin
        if (campaign) stray = stray + 1;
        errors = errors + 1;
        if (errors < 10)
          $display(
              "FAIL step %0d valid %b/%b meta %h/%h p %h/%h res %0d err %b",
              steps,
              out_valid,
              expect_valid,
              out_meta,
              history_meta[slot],
              out_p,
              history_p[slot],
              out_p_res,
              out_err
          );
      end
      if (out_valid && !wrong) checked = checked + 1;
    end
  endtask

  task automatic step(input valid, input [31:0] a, input [31:0] b, input integer prime);
    integer slot;
    begin
      @(negedge clk);
      check_outputs();
      if (campaign && window_open && steps == window_end) close_window();
      // Reset reaches the valid registers at the coming edge, so nothing in flight comes out.
      if (hold_reset) for (slot = 0; slot < HISTORY; slot = slot + 1) history_valid[slot] = 1'b0;
      slot = steps % HISTORY;
      rst_n = !hold_reset;
      in_valid = valid;
      in_a = a;
      in_a_res = res127({32'd0, a});
      in_b = b;
      in_b_res = res127({32'd0, b});
      in_q = primes[prime];
      in_qinv = q_inverse[prime];
      in_meta = valid ? next_id : BUBBLE_META;
      history_valid[slot] = valid && !hold_reset;
      history_meta[slot] = in_meta;
      history_p[slot] = mont_ref(a, b, prime);
      if (valid) next_id = (next_id + 1) % BUBBLE_META;
      steps = steps + 1;
    end
  endtask

  task automatic close_window;
    begin
      window_open = 1'b0;
      if (window_silent) begin
        silent = silent + 1;
        errors = errors + 1;
        $display("FAIL silent corruption, upset point %0d", window_point);
      end else if (window_err) detected = detected + 1;
      else if (window_residue) residue_caught = residue_caught + 1;
      else masked = masked + 1;
    end
  endtask

  // RANDOM OPERANDS
  function automatic [31:0] random_below(input [31:0] limit);
    random_below = $urandom % limit;
  endfunction

  function automatic [31:0] pick_a(input integer prime);
    integer kind;
    begin
      kind = $urandom % 16;
      case (kind)
        0: pick_a = 32'd0;
        1: pick_a = primes[prime] - 1;
        2: pick_a = 32'h7fff_ffff;
        3: pick_a = 32'hffff_ffff;
        4: pick_a = 32'd1;
        5, 6, 7: pick_a = $urandom;
        8, 9: pick_a = $urandom & 32'h7fff_ffff;
        default: pick_a = random_below(primes[prime]);
      endcase
    end
  endfunction

  function automatic [31:0] pick_b(input integer prime);
    integer kind;
    begin
      kind = $urandom % 12;
      case (kind)
        0: pick_b = 32'd0;
        1: pick_b = primes[prime] - 1;
        2: pick_b = 32'd1;
        default: pick_b = random_below(primes[prime]);
      endcase
    end
  endfunction

  task automatic random_step(input integer valid_percent);
    integer prime;
    begin
      prime = $urandom % PRIMES;
      step(($urandom % 100) < valid_percent, pick_a(prime), pick_b(prime), prime);
    end
  endtask

  task automatic drain;
    integer index;
    begin
      for (index = 0; index < LATENCY + 2; index = index + 1) step(1'b0, 32'd0, 32'd0, 0);
    end
  endtask

  // CAMPAIGN
  task automatic inject(input integer select);
    begin
      window_open = 1'b1;
      window_err = 1'b0;
      window_residue = 1'b0;
      window_silent = 1'b0;
      window_end = steps + LATENCY + 1;
      window_point = select;
      upset(select, 1'b0);
      random_step(85);
      injected = injected + 1;
    end
  endtask

  // The lane sees a = 1000 (residue 111) and b = 127 (residue 0), so a*b has residue 0 whatever a
  // is. Each bit of the a input register is flipped in the cycle the operand is registered, and
  // only the operand recheck can see it.
  task automatic operand_times_127;
    integer bit_index;
    integer caught;
    integer index;
    begin
      caught = 0;
      for (bit_index = 0; bit_index < 32; bit_index = bit_index + 1) begin
        @(negedge clk);
        in_valid = 1'b1;
        in_a = 32'd1000;
        in_a_res = res127(64'd1000);
        in_b = 32'd127;
        in_b_res = 7'd0;
        in_q = primes[2];
        in_qinv = q_inverse[2];
        in_meta = 16'h0127;
        upset(UPSET_A + bit_index, 1'b0);
        @(negedge clk);
        in_valid = 1'b0;
        if (dut.a_reg !== (32'd1000 ^ (32'd1 << bit_index)) || dut.a_res_reg !== 7'd111) begin
          errors = errors + 1;
          $display("FAIL a register not flipped as planned at bit %0d", bit_index);
        end
        for (index = 0; index < LATENCY - 1; index = index + 1) @(negedge clk);
        if (out_valid && out_err) caught = caught + 1;
        else begin
          errors = errors + 1;
          $display("FAIL a*127 with a bit %0d flipped: valid %b err %b p %h", bit_index, out_valid,
                   out_err, out_p);
        end
      end
      $display("operand times 127: %0d of 32 flips of a detected", caught);
    end
  endtask

  // STIMULUS
  integer prime;
  integer index;
  integer pass;
  integer select;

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
    for (prime = 0; prime < PRIMES; prime = prime + 1) begin
      r_inverse[prime] = find_r_inverse(primes[prime]);
      q_inverse[prime] = find_q_inverse(primes[prime]);
      if (primes[prime] * q_inverse[prime] !== 32'hffff_ffff) begin
        errors = errors + 1;
        $display("FAIL q inverse of %0d", primes[prime]);
      end
    end
    for (index = 0; index < HISTORY; index = index + 1) history_valid[index] = 1'b0;

    repeat (3) step(1'b0, 32'd0, 32'd0, 0);
    hold_reset = 1'b0;

    // edges, every prime
    for (prime = 0; prime < PRIMES; prime = prime + 1) begin
      step(1'b1, 32'd0, 32'd0, prime);
      step(1'b1, 32'd0, primes[prime] - 1, prime);
      step(1'b1, primes[prime] - 1, primes[prime] - 1, prime);
      step(1'b1, primes[prime] - 1, 32'd1, prime);
      step(1'b1, 32'h7fff_ffff, primes[prime] - 1, prime);
      step(1'b1, 32'hffff_ffff, primes[prime] - 1, prime);
      step(1'b1, 32'd1, 32'd1, prime);
      step(1'b1, 32'h8000_0000, primes[prime] - 1, prime);
    end

    // random, back to back and with bubbles
    for (index = 0; index < RANDOM_PER_PRIME * PRIMES; index = index + 1)
    random_step(index < 4000 ? 100 : 80);
    drain();

    // reset in mid-traffic, then a word in the first cycle after reset
    for (index = 0; index < 2 * LATENCY; index = index + 1) random_step(100);
    hold_reset = 1'b1;
    for (index = 0; index < 3; index = index + 1) random_step(100);
    hold_reset = 1'b0;
    for (index = 0; index < 20; index = index + 1) random_step(100);
    drain();
    $display("functional: %0d words checked, %0d errors", checked, errors);

    // fault campaign over every register bit of the lane
    campaign = 1'b1;
    $display("campaign: %0d upset points, every register bit and the correction select",
             UPSET_POINTS);
    for (pass = 0; pass < CAMPAIGN_PASSES; pass = pass + 1) begin
      for (select = 0; select < UPSET_POINTS; select = select + 1) begin
        random_step(85);
        inject(select);
        for (index = 0; index < LATENCY + 1; index = index + 1) random_step(85);
      end
    end
    drain();
    campaign = 1'b0;
    $display("campaign: injected %0d, detected %0d, masked %0d, silent %0d", injected,
             detected + residue_caught, masked, silent);
    $display("campaign: detected by err %0d, by the carried residue %0d", detected, residue_caught);
    if (stray != 0) $display("FAIL %0d mismatches outside fault windows", stray);

    operand_times_127();

    if (errors == 0 && silent == 0) $display("PASS tb_modmul");
    else $display("FAIL tb_modmul: %0d errors", errors);
    $finish;
  end

endmodule
