// Modular adder and subtractor, one and two stages, against testbench arithmetic and faults.
module tb_modadd;

  localparam META_WIDTH = 16;
  localparam DUTS = 4;
  localparam HISTORY = 16;
  localparam PRIMES = 7;
  localparam EDGE_SPAN = 12;
  localparam RANDOM_PER_PRIME = 4000;
  localparam CAMPAIGN_PASSES = 8;
  localparam WINDOW = 5;
  localparam WATCHDOG_CYCLES = 400000;
  localparam [META_WIDTH-1:0] BUBBLE_META = {META_WIDTH{1'b1}};

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg hold_reset = 1'b1;
  reg in_valid = 1'b0;
  reg [31:0] in_a = 32'd0;
  reg [6:0] in_a_res = 7'd0;
  reg [31:0] in_b = 32'd0;
  reg [6:0] in_b_res = 7'd0;
  reg [31:0] in_q = 32'd0;
  reg [META_WIDTH-1:0] in_meta = BUBBLE_META;

  wire out_valid[0:DUTS-1];
  wire [31:0] out_result[0:DUTS-1];
  wire [6:0] out_result_res[0:DUTS-1];
  wire [META_WIDTH-1:0] out_meta[0:DUTS-1];
  wire out_err[0:DUTS-1];

  integer latency[0:DUTS-1];
  reg is_sub[0:DUTS-1];

  integer cycles = 0;
  integer steps = 0;
  integer errors = 0;
  integer checked = 0;
  integer seed;

  reg history_valid[0:HISTORY-1];
  reg [META_WIDTH-1:0] history_meta[0:HISTORY-1];
  reg [31:0] history_sum[0:HISTORY-1];
  reg [31:0] history_difference[0:HISTORY-1];

  reg campaign = 1'b0;
  integer target = 0;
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

  reg [31:0] primes[0:PRIMES-1];
  reg [META_WIDTH-1:0] next_id = 0;

  // DUTS
  lmf_modadd #(
      .STAGES    (1),
      .META_WIDTH(META_WIDTH)
  ) u_add_1 (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid),
      .in_a          (in_a),
      .in_a_res      (in_a_res),
      .in_b          (in_b),
      .in_b_res      (in_b_res),
      .in_q          (in_q),
      .in_meta       (in_meta),
      .out_valid     (out_valid[0]),
      .out_result    (out_result[0]),
      .out_result_res(out_result_res[0]),
      .out_meta      (out_meta[0]),
      .out_err       (out_err[0])
  );

  lmf_modadd #(
      .STAGES    (2),
      .META_WIDTH(META_WIDTH)
  ) u_add_2 (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid),
      .in_a          (in_a),
      .in_a_res      (in_a_res),
      .in_b          (in_b),
      .in_b_res      (in_b_res),
      .in_q          (in_q),
      .in_meta       (in_meta),
      .out_valid     (out_valid[1]),
      .out_result    (out_result[1]),
      .out_result_res(out_result_res[1]),
      .out_meta      (out_meta[1]),
      .out_err       (out_err[1])
  );

  lmf_modsub #(
      .STAGES    (1),
      .META_WIDTH(META_WIDTH)
  ) u_sub_1 (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid),
      .in_a          (in_a),
      .in_a_res      (in_a_res),
      .in_b          (in_b),
      .in_b_res      (in_b_res),
      .in_q          (in_q),
      .in_meta       (in_meta),
      .out_valid     (out_valid[2]),
      .out_result    (out_result[2]),
      .out_result_res(out_result_res[2]),
      .out_meta      (out_meta[2]),
      .out_err       (out_err[2])
  );

  lmf_modsub #(
      .STAGES    (2),
      .META_WIDTH(META_WIDTH)
  ) u_sub_2 (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid),
      .in_a          (in_a),
      .in_a_res      (in_a_res),
      .in_b          (in_b),
      .in_b_res      (in_b_res),
      .in_q          (in_q),
      .in_meta       (in_meta),
      .out_valid     (out_valid[3]),
      .out_result    (out_result[3]),
      .out_result_res(out_result_res[3]),
      .out_meta      (out_meta[3]),
      .out_err       (out_err[3])
  );

  // UPSETS
  `define UPSET_META_WIDTH META_WIDTH
  `define UPSET_STAGES 1
  `define UPSET_CHECKER u_lmf_modadd_chk
  `define UPSET_TARGET u_add_1
  if (1) begin : g_upset_add_1
    `include "lmf_modadd_upset.svh"
  end
  `undef UPSET_TARGET
  `undef UPSET_CHECKER
  `define UPSET_CHECKER u_lmf_modsub_chk
  `define UPSET_TARGET u_sub_1
  if (1) begin : g_upset_sub_1
    `include "lmf_modadd_upset.svh"
  end
  `undef UPSET_TARGET
  `undef UPSET_CHECKER
  `undef UPSET_STAGES

  `define UPSET_STAGES 2
  `define UPSET_MIDDLE
  `define UPSET_CHECKER u_lmf_modadd_chk
  `define UPSET_TARGET u_add_2
  if (1) begin : g_upset_add_2
    `include "lmf_modadd_upset.svh"
  end
  `undef UPSET_TARGET
  `undef UPSET_CHECKER
  `define UPSET_CHECKER u_lmf_modsub_chk
  `define UPSET_TARGET u_sub_2
  if (1) begin : g_upset_sub_2
    `include "lmf_modadd_upset.svh"
  end
  `undef UPSET_TARGET
  `undef UPSET_CHECKER
  `undef UPSET_MIDDLE
  `undef UPSET_STAGES
  `undef UPSET_META_WIDTH

  function automatic integer upset_points(input integer dut);
    case (dut)
      0: upset_points = g_upset_add_1.UPSET_POINTS;
      1: upset_points = g_upset_add_2.UPSET_POINTS;
      2: upset_points = g_upset_sub_1.UPSET_POINTS;
      default: upset_points = g_upset_sub_2.UPSET_POINTS;
    endcase
  endfunction

  task automatic upset(input integer dut, input integer point);
    case (dut)
      0: g_upset_add_1.upset(point, 1'b0);
      1: g_upset_add_2.upset(point, 1'b0);
      2: g_upset_sub_1.upset(point, 1'b0);
      default: g_upset_sub_2.upset(point, 1'b0);
    endcase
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

  function automatic [6:0] res127(input [31:0] value);
    res127 = value % 127;
  endfunction

  // ONE CYCLE
  task automatic check_dut(input integer dut);
    integer slot;
    reg expect_valid;
    reg [31:0] expect_result;
    reg wrong;
    begin
      slot = (steps - latency[dut] + HISTORY) % HISTORY;
      expect_valid = (steps >= latency[dut]) && history_valid[slot];
      expect_result = is_sub[dut] ? history_difference[slot] : history_sum[slot];
      wrong = (out_valid[dut] !== expect_valid);
      if (!wrong && out_valid[dut]) begin
        wrong = (out_meta[dut] !== history_meta[slot]) || (out_result[dut] !== expect_result)
            || (out_result_res[dut] !== res127(expect_result));
      end
      if (campaign && window_open && dut == target) begin
        if (out_valid[dut] && out_err[dut]) window_err = 1'b1;
        else if (wrong && out_valid[dut] && out_result_res[dut] !== res127(out_result[dut]))
          window_residue = 1'b1;
        else if (wrong) window_silent = 1'b1;
      end else if (wrong || (out_valid[dut] && out_err[dut] !== 1'b0)) begin
        errors = errors + 1;
        if (errors < 10)
          $display(
              "FAIL step %0d dut %0d valid %b/%b result %h/%h res %0d err %b",
              steps,
              dut,
              out_valid[dut],
              expect_valid,
              out_result[dut],
              expect_result,
              out_result_res[dut],
              out_err[dut]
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
        $display("FAIL silent corruption, dut %0d upset point %0d", target, window_point);
      end else if (window_err) detected = detected + 1;
      else if (window_residue) residue_caught = residue_caught + 1;
      else masked = masked + 1;
    end
  endtask

  task automatic step(input valid, input [31:0] a, input [31:0] b, input [31:0] q);
    integer slot;
    integer dut;
    begin
      @(negedge clk);
      for (dut = 0; dut < DUTS; dut = dut + 1) check_dut(dut);
      if (campaign && window_open && steps == window_end) close_window();
      // Reset reaches the valid registers at the coming edge, so nothing in flight comes out.
      if (hold_reset) for (slot = 0; slot < HISTORY; slot = slot + 1) history_valid[slot] = 1'b0;
      slot = steps % HISTORY;
      rst_n = !hold_reset;
      in_valid = valid;
      in_a = a;
      in_a_res = res127(a);
      in_b = b;
      in_b_res = res127(b);
      in_q = q;
      in_meta = valid ? next_id : BUBBLE_META;
      history_valid[slot] = valid && !hold_reset;
      history_meta[slot] = in_meta;
      history_sum[slot] = ({32'd0, a} + {32'd0, b}) % {32'd0, q};
      history_difference[slot] = ({32'd0, a} + {32'd0, q} - {32'd0, b}) % {32'd0, q};
      if (valid) next_id = (next_id + 1) % BUBBLE_META;
      steps = steps + 1;
    end
  endtask

  task automatic random_step(input integer valid_percent);
    reg [31:0] q;
    begin
      q = primes[$urandom%PRIMES];
      step(($urandom % 100) < valid_percent, $urandom % q, $urandom % q, q);
    end
  endtask

  task automatic drain;
    begin
      repeat (4) step(1'b0, 32'd0, 32'd0, primes[0]);
    end
  endtask

  // CORRECTION SELECT UPSET
  // The select of the correction is flipped (upset point 0) while the operands sit right at the
  // wrap. The wrong word then has a matching residue, and only the range comparator can flag it.
  task automatic select_upset(input integer dut, input [31:0] a, input [31:0] b, input [31:0] q,
                              input [31:0] wrong_result, input residue_matches);
    integer index;
    begin
      @(negedge clk);
      in_valid = 1'b1;
      in_a = a;
      in_a_res = res127(a);
      in_b = b;
      in_b_res = res127(b);
      in_q = q;
      in_meta = 16'h5e1e;
      upset(dut, 0);
      @(negedge clk);
      in_valid = 1'b0;
      for (index = 1; index < latency[dut]; index = index + 1) @(negedge clk);
      if (out_valid[dut] && out_err[dut] && out_result[dut] == wrong_result
          && (out_result_res[dut] == res127(
              wrong_result
          )) == residue_matches)
        $display(
            "select upset dut %0d: result %0d, residue %0s, err raised",
            dut,
            out_result[dut],
            residue_matches ? "matching" : "wrong"
        );
      else begin
        errors = errors + 1;
        $display("FAIL select upset dut %0d: valid %b err %b result %0d res %0d", dut,
                 out_valid[dut], out_err[dut], out_result[dut], out_result_res[dut]);
      end
    end
  endtask

  // STIMULUS
  integer prime;
  integer index;
  integer other;
  integer pass;
  integer select;
  integer dut;
  reg [31:0] q;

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
    latency[0] = 1;
    latency[1] = 2;
    latency[2] = 1;
    latency[3] = 2;
    is_sub[0] = 1'b0;
    is_sub[1] = 1'b0;
    is_sub[2] = 1'b1;
    is_sub[3] = 1'b1;
    for (index = 0; index < HISTORY; index = index + 1) history_valid[index] = 1'b0;

    repeat (3) step(1'b0, 32'd0, 32'd0, primes[0]);
    hold_reset = 1'b0;

    // both ends of the range, every pair
    for (prime = 0; prime < PRIMES; prime = prime + 1) begin
      q = primes[prime];
      for (index = 0; index < 2 * EDGE_SPAN; index = index + 1) begin
        for (other = 0; other < 2 * EDGE_SPAN; other = other + 1) begin
          step(1'b1, index < EDGE_SPAN ? index : q - 2 * EDGE_SPAN + index,
               other < EDGE_SPAN ? other : q - 2 * EDGE_SPAN + other, q);
        end
      end
      // pairs around a + b = q and a = b
      for (index = 0; index < 200; index = index + 1) begin
        other = 3 + $urandom % (q - 6);
        step(1'b1, other, q - other + ($urandom % 5) - 2, q);
        step(1'b1, other, other + ($urandom % 3) - 1, q);
      end
    end

    for (index = 0; index < RANDOM_PER_PRIME * PRIMES; index = index + 1) random_step(90);
    drain();

    // reset in mid-traffic, then a word in the first cycle after reset
    for (index = 0; index < 5; index = index + 1) random_step(100);
    hold_reset = 1'b1;
    for (index = 0; index < 3; index = index + 1) random_step(100);
    hold_reset = 1'b0;
    for (index = 0; index < 20; index = index + 1) random_step(100);
    drain();
    $display("functional: %0d results checked, %0d errors", checked, errors);

    // correction select upsets
    q = primes[4];
    select_upset(0, q - 100, 105, q, q + 5, 1'b1);
    select_upset(1, q - 100, 105, q, q + 5, 1'b1);
    select_upset(2, 32'd105, 32'd100, q, q + 5, 1'b1);
    select_upset(3, 32'd105, 32'd100, q, q + 5, 1'b1);
    select_upset(0, q - 100, 95, q, 32'hffff_fffb, 1'b0);
    select_upset(3, 32'd95, 32'd100, q, 32'hffff_fffb, 1'b0);
    drain();

    // every register bit of every DUT, several passes
    campaign = 1'b1;
    for (dut = 0; dut < DUTS; dut = dut + 1) begin
      target = dut;
      for (pass = 0; pass < CAMPAIGN_PASSES; pass = pass + 1) begin
        for (select = 0; select < upset_points(dut); select = select + 1) begin
          random_step(85);
          window_open = 1'b1;
          window_err = 1'b0;
          window_residue = 1'b0;
          window_silent = 1'b0;
          window_end = steps + WINDOW - 1;
          window_point = select;
          upset(dut, select);
          random_step(85);
          injected = injected + 1;
          for (index = 0; index < WINDOW; index = index + 1) random_step(85);
        end
      end
    end
    drain();
    campaign = 1'b0;
    $display("campaign: %0d, %0d, %0d and %0d upset points", upset_points(0), upset_points(1),
             upset_points(2), upset_points(3));
    $display("campaign: injected %0d, detected %0d, masked %0d, silent %0d", injected,
             detected + residue_caught, masked, silent);
    $display("campaign: detected by err %0d, by the carried residue %0d", detected, residue_caught);

    if (errors == 0 && silent == 0) $display("PASS tb_modadd");
    else $display("FAIL tb_modadd: %0d errors", errors);
    $finish;
  end

endmodule
