// Random hazard traffic over eight contexts, with a reset in mid-traffic.

module tb_sb;

  localparam WATCHDOG_CYCLES = 200000;
  localparam CONTEXTS = 8;
`ifdef VERILATOR
  localparam JOBS = 6;
`else
  // Icarus runs the same traffic at a third of the length to stay within the time budget.
  localparam JOBS = 2;
`endif

  reg     clk = 1'b0;
  reg     rst_n = 1'b0;
  integer seed;
  integer c;
  integer j;

  sb_bench u_bench (
      .clk  (clk),
      .rst_n(rst_n)
  );

  always #5 clk = ~clk;

  always @(posedge clk) begin
    if (u_bench.cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog after %0d cycles", u_bench.cycle);
      $finish;
    end
  end

  task automatic load_jobs;
    begin
      for (j = 0; j < JOBS; j = j + 1) begin
        for (c = 0; c < CONTEXTS; c = c + 1) u_bench.gen_job(c, 12 + ($urandom % 24));
      end
    end
  endtask

  initial begin
    seed = 41;
    c = $urandom(seed);
    u_bench.rate_residue = 40;
    u_bench.rate_fault = 4;
    u_bench.rate_abort = 60;
    u_bench.max_latency = 24;
    u_bench.ready_pct = 75;
    u_bench.disp_pct = 85;
    load_jobs;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // reset in mid-traffic, then a dispatch in the first cycle after it
    repeat (4000) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    u_bench.reset_models;
    // the second half runs against a memory manager that applies retires and releases late
    u_bench.ret_delay = 3;
    u_bench.release_period = 2;
    load_jobs;
    repeat (3) @(posedge clk);
    c = u_bench.n_dispatch;
    rst_n <= 1'b1;
    @(posedge clk);
    #1;
    if (u_bench.n_dispatch != c + 1) u_bench.fail("no dispatch in the first cycle", -1);

    u_bench.run_until_idle(150000);
    u_bench.final_checks;

    $display("issues %0d reissues %0d retires %0d commits %0d faults %0d kills %0d no-fit %0d",
             u_bench.n_issue, u_bench.n_reissue, u_bench.n_retire, u_bench.n_commit,
             u_bench.n_faults, u_bench.n_kills, u_bench.n_nofit);
    $display("jobs ended %0d, cycles with three issues %0d, most issues in a cycle %0d",
             u_bench.n_jend, u_bench.n_triple, u_bench.max_issue_cycle);
    $display("reservation answers held for late retires or releases %0d", u_bench.n_held_answers);
    $display("twiddle failures on the NTT port %0d", u_bench.n_twiddle);
    if (u_bench.n_reissue == 0) u_bench.fail("no reissue exercised", -1);
    if (u_bench.n_kills == 0) u_bench.fail("no kill exercised", -1);
    if (u_bench.n_nofit == 0) u_bench.fail("no reservation wait exercised", -1);
    if (u_bench.n_held_answers == 0) u_bench.fail("no answer held for the memory manager", -1);
    if (u_bench.n_jend < CONTEXTS * JOBS / 2) u_bench.fail("too few jobs ended", u_bench.n_jend);
    if (u_bench.errors == 0) $display("PASS sb");
    else $display("FAIL sb %0d errors", u_bench.errors);
    $finish;
  end

endmodule
