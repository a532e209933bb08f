// Directed scoreboard cases and the protocol model's counterexamples.
`include "lmf_defs.vh"

module tb_sb_directed;

  localparam WATCHDOG_CYCLES = 100000;
  localparam DMA = 4;
  localparam NTT = 1;

  reg                clk = 1'b0;
  reg                rst_n = 1'b0;
  integer            seed;
  integer            failed_tests;
  integer            errors_before;
  reg     [8*40-1:0] test_name;

  // sequence numbers of the current test
  integer            a;
  integer            b;
  integer            c;
  integer            d;
  integer            e;
  integer            f;
  integer            g;
  integer            h;
  integer            k;
  integer            job;
  integer            limit;
  reg [`LMF_UOP_W-1:0] offered;  // issue port of the DMA
  integer            hits;

  sb_bench u_bench (
      .clk  (clk),
      .rst_n(rst_n)
  );

  always #5 clk = ~clk;

  always @(posedge clk) begin
    if (u_bench.cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog after %0d cycles in %0s", u_bench.cycle, test_name);
      $finish;
    end
  end

  // =====================================================================
  // TEST FRAME
  // =====================================================================
  // Each case starts from reset with its program already queued, so its first dispatch is taken
  // in the first cycle after reset.
  task automatic report;
    begin
      if (u_bench.errors == errors_before) begin
        $display("ok   %0s", test_name);
      end else begin
        $display("FAIL %0s", test_name);
        failed_tests = failed_tests + 1;
      end
    end
  endtask

  task automatic setup(input [8*40-1:0] name);
    integer p;
    begin
      if (test_name != "reset") report;
      rst_n <= 1'b0;
      @(posedge clk);
      u_bench.reset_models;
      u_bench.exact_timing = 1;
      u_bench.rate_residue = 0;
      u_bench.rate_fault = 0;
      u_bench.rate_abort = 0;
      u_bench.max_latency = 4;
      u_bench.abort_latency = 1;
      u_bench.kill_delay = 0;
      u_bench.ret_delay = 0;
      u_bench.release_period = 0;
      for (p = 0; p < 6; p = p + 1) u_bench.unit_hold[p] = 0;
      test_name = name;
      errors_before = u_bench.errors;
      @(posedge clk);
    end
  endtask

  task automatic go;
    integer taken;
    begin
      taken = u_bench.n_dispatch;
      rst_n <= 1'b1;
      @(posedge clk);
      #1;
      if (u_bench.n_dispatch != taken + 1) u_bench.fail("no dispatch in the first cycle", -1);
    end
  endtask

  task automatic check(input integer condition, input [8*72-1:0] what);
    begin
      if (!condition) u_bench.fail(what, -1);
    end
  endtask

  task automatic finish_test;
    begin
      u_bench.run_until_idle(20000);
      u_bench.final_checks;
    end
  endtask

  task automatic wait_for(input integer seq, input integer limit_cycles);
    integer start;
    begin
      start = u_bench.cycle;
      while ((u_bench.s_issue_cycle[seq] < 0) && (u_bench.cycle - start < limit_cycles))
      @(posedge clk);
    end
  endtask

  task automatic wait_retired(input integer seq, input integer limit_cycles);
    integer start;
    begin
      start = u_bench.cycle;
      while ((u_bench.s_ret_cycle[seq] < 0) && (u_bench.cycle - start < limit_cycles))
      @(posedge clk);
    end
  endtask

  // =====================================================================
  // CASES
  // =====================================================================
  // y = NTT(x) waits for a held NTT unit while FREE x retires, and the reader still finds x.
  task automatic free_behind_stalled_reader;
    begin
      setup("free_behind_stalled_reader");
      u_bench.unit_hold[NTT] = 1;
      u_bench.add_begin(0, 16, job);
      u_bench.add_op(0, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, a);
      u_bench.add_op(0, `LMF_OP_NTT_FWD, 0, 10, 2, 1, 0, 0, b);
      u_bench.add_op(0, `LMF_OP_FREE, 0, 10, 1, 0, 0, 0, c);
      u_bench.add_op(0, `LMF_OP_STORE, 0, 10, 0, 2, 0, 0, d);
      u_bench.add_op(0, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, e);
      u_bench.add_begin(1, 16, job);
      u_bench.add_op(1, `LMF_OP_LOAD, 1, 10, 0, 0, 0, 0, f);
      u_bench.add_op(1, `LMF_OP_LOAD, 1, 10, 1, 0, 0, 0, g);
      u_bench.add_op(1, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, h);
      go;
      wait_retired(c, 500);
      repeat (20) @(posedge clk);
      u_bench.unit_hold[NTT] = 0;
      finish_test;
      check(u_bench.s_commit[c] == 1, "FREE did not commit");
      check(u_bench.s_ret_cycle[c] < u_bench.s_issue_cycle[b], "FREE did not retire first");
      check(u_bench.s_commit[b] == 1, "reader did not commit");
    end
  endtask

  // FREE x waits for the LOAD of x that is still in flight.
  task automatic free_behind_inflight_writer;
    begin
      setup("free_behind_inflight_writer");
      u_bench.add_begin(0, 16, job);
      u_bench.add_op(0, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, a);
      u_bench.s_lat[a][0] = 40;
      u_bench.add_op(0, `LMF_OP_FREE, 0, 10, 1, 0, 0, 0, b);
      u_bench.add_op(0, `LMF_OP_KEY_LOAD, 0, 10, 2, 0, 0, 0, c);
      u_bench.add_op(0, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, d);
      go;
      finish_test;
      check(u_bench.s_ret_cycle[b] > u_bench.s_ret_cycle[a], "FREE passed the writer");
      check(u_bench.s_commit[a] && u_bench.s_commit[b], "commits missing");
      check(u_bench.s_ret_cycle[c] < u_bench.s_ret_cycle[a], "independent LOAD was held");
    end
  endtask

  // y = NTT(x) fails its residue check after a younger x = a*b has committed, and the reissue
  // still reads the old x.
  task automatic ntt_retry_younger_writer;
    begin
      setup("ntt_retry_younger_writer");
      u_bench.add_begin(0, 16, job);
      u_bench.add_op(0, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, a);
      u_bench.add_op(0, `LMF_OP_LOAD, 1, 10, 3, 0, 0, 0, b);
      u_bench.add_op(0, `LMF_OP_NTT_FWD, 0, 10, 2, 1, 0, 0, c);
      u_bench.s_lat[c][0]   = 40;
      u_bench.s_force[c][0] = `LMF_ST_RESIDUE;
      u_bench.s_force[c][1] = `LMF_ST_CLEAN;
      u_bench.add_op(0, `LMF_OP_MUL, 0, 10, 1, 3, 4, 0, d);
      u_bench.add_op(0, `LMF_OP_STORE, 0, 10, 0, 2, 0, 0, e);
      u_bench.add_op(0, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, f);
      go;
      finish_test;
      check(u_bench.s_reissue_cycle[c] > 0, "no reissue");
      check(u_bench.s_ret_cycle[d] < u_bench.s_reissue_cycle[c],
            "younger writer not committed first");
      check(u_bench.s_commit[c] && u_bench.s_commit[d], "commits missing");
    end
  endtask

  // x = NTT(x) fails once, and the younger writer of x waits for the reissue to retire.
  task automatic inplace_ntt_retry;
    begin
      setup("inplace_ntt_retry");
      u_bench.add_begin(0, 16, job);
      u_bench.add_op(0, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, a);
      u_bench.add_op(0, `LMF_OP_LOAD, 0, 10, 5, 0, 0, 0, b);
      u_bench.add_op(0, `LMF_OP_NTT_INV, 0, 10, 1, 1, 0, 0, c);
      u_bench.s_lat[c][0]   = 30;
      u_bench.s_force[c][0] = `LMF_ST_RESIDUE;
      u_bench.s_force[c][1] = `LMF_ST_CLEAN;
      u_bench.add_op(0, `LMF_OP_COPY, 0, 10, 1, 5, 0, 0, d);
      u_bench.add_op(0, `LMF_OP_STORE, 0, 10, 0, 1, 0, 0, e);
      u_bench.add_op(0, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, f);
      go;
      finish_test;
      check(u_bench.s_reissue_cycle[c] > 0, "no reissue");
      check(u_bench.s_issue_cycle[d] > u_bench.s_ret_cycle[c], "writer passed the retry");
      check(u_bench.s_commit[c] && u_bench.s_commit[d], "commits missing");
    end
  endtask

  // x = MAC(p, q, x) fails once and is reissued from the same three versions.
  task automatic inplace_mac_retry;
    begin
      setup("inplace_mac_retry");
      u_bench.add_begin(0, 16, job);
      u_bench.add_op(0, `LMF_OP_LOAD, 2, 10, 1, 0, 0, 0, a);
      u_bench.add_op(0, `LMF_OP_MAC, 0, 10, 3, 1, 2, 3, b);
      u_bench.s_lat[b][0]   = 12;
      u_bench.s_force[b][0] = `LMF_ST_RESIDUE;
      u_bench.s_force[b][1] = `LMF_ST_CLEAN;
      u_bench.add_op(0, `LMF_OP_STORE, 0, 10, 0, 3, 0, 0, c);
      u_bench.add_op(0, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, d);
      go;
      finish_test;
      check(u_bench.s_reissue_cycle[b] > 0, "no reissue");
      check(u_bench.s_commit[b] == 1, "MAC did not commit");
      check(u_bench.s_issue_cycle[c] > u_bench.s_ret_cycle[b], "STORE read before the retry");
    end
  endtask

  // A job declaring its peak has STORE x held behind another context's DMA transfer. FREE x
  // retires, and z = NTT(y) does not fit until the STORE releases x, so it must wait.
  task automatic quota_wait(input integer peak, input integer must_fault);
    begin
      u_bench.quota_allowed[0] = must_fault;
      u_bench.add_begin(0, peak, job);
      u_bench.add_op(0, `LMF_OP_LOAD, 0, 16, 1, 0, 0, 0, a);
      u_bench.add_op(0, `LMF_OP_LOAD, 0, 16, 2, 0, 0, 0, b);
      go;
      wait_retired(b, 200);
      u_bench.add_begin(1, 64, job);
      u_bench.add_op(1, `LMF_OP_LOAD, 0, 16, 0, 0, 0, 0, h);
      u_bench.s_lat[h][0] = 200;
      u_bench.add_op(1, `LMF_OP_JOB_END, 0, 16, 0, 0, 0, 0, k);
      wait_for(h, 100);
      u_bench.add_op(0, `LMF_OP_STORE, 0, 16, 0, 1, 0, 0, c);
      u_bench.add_op(0, `LMF_OP_FREE, 0, 16, 1, 0, 0, 0, d);
      u_bench.add_op(0, `LMF_OP_NTT_FWD, 0, 16, 3, 2, 0, 0, e);
      u_bench.add_op(0, `LMF_OP_STORE, 0, 16, 0, 3, 0, 0, f);
      u_bench.add_op(0, `LMF_OP_JOB_END, 0, 16, 0, 0, 0, 0, g);
      finish_test;
      check(u_bench.s_ret_cycle[d] < u_bench.s_ret_cycle[c], "FREE did not pass the held STORE");
      check(u_bench.s_rsv_asks[e] >= 2, "NTT never had to wait for pages");
    end
  endtask

  task automatic quota_exact_peak;
    begin
      setup("quota_exact_peak");
      quota_wait(192, 0);
      check(u_bench.c_flt_count[0] == 0, "correctly declared job faulted");
      check(u_bench.s_commit[e] == 1, "NTT did not commit");
      check(u_bench.s_issue_cycle[e] > u_bench.s_ret_cycle[c], "NTT issued before x was released");
      check(u_bench.c_jobs_done[0] == 1, "job did not end");
    end
  endtask

  task automatic quota_under_declared;
    begin
      setup("quota_under_declared");
      quota_wait(128, 1);
      check(u_bench.c_last_code[0] == `LMF_FAULT_QUOTA, "no quota fault");
      check(u_bench.c_quota_cycle[0] > u_bench.s_ret_cycle[c], "quota fault raised too early");
      check(u_bench.s_issue_cycle[e] < 0, "NTT issued without pages");
      check(u_bench.s_commit[e] == 0, "NTT committed");
      check(u_bench.c_kills[0] == 1, "context not killed");
    end
  endtask

  // A job with one entry running, one waiting in the unit queue and two unissued is killed while
  // another context runs on.
  task automatic kill_issued_and_unissued;
    begin
      setup("kill_issued_and_unissued");
      u_bench.abort_latency = 30;
      u_bench.add_begin(2, 32, job);
      u_bench.add_op(2, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, a);
      u_bench.add_op(2, `LMF_OP_NTT_FWD, 0, 10, 2, 1, 0, 0, b);
      u_bench.s_lat[b][0] = 100;
      u_bench.add_op(2, `LMF_OP_ADD, 0, 10, 3, 2, 2, 0, c);
      u_bench.add_op(2, `LMF_OP_STORE, 0, 10, 0, 3, 0, 0, d);
      u_bench.add_op(2, `LMF_OP_KEY_LOAD, 0, 10, 4, 0, 0, 0, e);
      u_bench.s_lat[e][0] = 100;
      u_bench.add_op(2, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, f);
      u_bench.add_begin(3, 32, job);
      u_bench.add_op(3, `LMF_OP_LOAD, 1, 10, 1, 0, 0, 0, g);
      u_bench.add_op(3, `LMF_OP_ADD, 0, 10, 3, 1, 2, 0, h);
      u_bench.s_lat[h][0] = 60;
      u_bench.add_op(3, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, k);
      go;
      wait_for(b, 100);
      wait_for(e, 100);
      u_bench.kill_at[2] = u_bench.cycle + 2;
      finish_test;
      check(u_bench.s_commit[c] == 0 && u_bench.s_commit[d] == 0, "unissued entries committed");
      check(u_bench.s_ret_cycle[c] < u_bench.s_cpl_cycle[b], "unissued entry not dropped at once");
      check(u_bench.s_ret_cycle[d] < u_bench.s_cpl_cycle[b], "unissued entry not dropped at once");
      check(u_bench.s_commit[b] == 0 && u_bench.s_commit[e] == 0, "aborted entries committed");
      check(u_bench.s_commit[f] == 0, "JOB_END of the killed job committed");
      check(u_bench.c_kills[2] == 1, "kill did not complete");
      check(u_bench.c_jobs_done[3] == 1, "other context did not finish");
      check(u_bench.s_commit[h] == 1, "other context lost a commit");
    end
  endtask

  // Four entries of four unit kinds wait on one LOAD. Three issue in the cycle after it retires
  // and the fourth in the next cycle.
  task automatic three_issues;
    begin
      setup("three_issues");
      u_bench.add_begin(4, 32, job);
      u_bench.add_op(4, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, a);
      u_bench.s_lat[a][0] = 40;
      u_bench.add_op(4, `LMF_OP_ADD, 0, 10, 2, 1, 1, 0, b);
      u_bench.add_op(4, `LMF_OP_NTT_FWD, 0, 10, 3, 1, 0, 0, c);
      u_bench.add_op(4, `LMF_OP_AUTO_EVAL, 0, 10, 4, 1, 0, 0, d);
      u_bench.add_op(4, `LMF_OP_RDIV, 0, 10, 5, 1, 0, 0, e);
      u_bench.add_op(4, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, f);
      go;
      finish_test;
      check(u_bench.n_triple >= 1, "no cycle with three issues");
      check(u_bench.max_issue_cycle == 3, "more than three issues in a cycle");
      hits = 0;
      if (u_bench.s_issue_cycle[b] == u_bench.s_issue_cycle[c]) hits = hits + 1;
      if (u_bench.s_issue_cycle[b] == u_bench.s_issue_cycle[d]) hits = hits + 1;
      if (u_bench.s_issue_cycle[b] == u_bench.s_issue_cycle[e]) hits = hits + 1;
      if (u_bench.s_issue_cycle[c] == u_bench.s_issue_cycle[d]) hits = hits + 1;
      if (u_bench.s_issue_cycle[c] == u_bench.s_issue_cycle[e]) hits = hits + 1;
      if (u_bench.s_issue_cycle[d] == u_bench.s_issue_cycle[e]) hits = hits + 1;
      check(hits == 3, "issue cycles are not three plus one");
    end
  endtask

  // Younger entries of the context wait for the FENCE, which waits for every older entry.
  task automatic fence_order;
    begin
      setup("fence_order");
      u_bench.add_begin(5, 16, job);
      u_bench.add_op(5, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, a);
      u_bench.s_lat[a][0] = 30;
      u_bench.add_op(5, `LMF_OP_FENCE, 0, 10, 0, 0, 0, 0, b);
      u_bench.add_op(5, `LMF_OP_KEY_LOAD, 0, 10, 2, 0, 0, 0, c);
      u_bench.add_op(5, `LMF_OP_NOP, 0, 10, 0, 0, 0, 0, d);
      u_bench.add_op(5, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, e);
      u_bench.add_begin(6, 16, job);
      u_bench.add_op(6, `LMF_OP_KEY_LOAD, 0, 10, 2, 0, 0, 0, f);
      u_bench.add_op(6, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, g);
      go;
      finish_test;
      check(u_bench.s_ret_cycle[b] > u_bench.s_ret_cycle[a], "FENCE retired early");
      check(u_bench.s_issue_cycle[c] > u_bench.s_ret_cycle[b], "entry passed the FENCE");
      check(u_bench.s_ret_cycle[e] > u_bench.s_ret_cycle[d], "JOB_END retired early");
      check(u_bench.s_ret_cycle[f] < u_bench.s_ret_cycle[a], "other context waited on the FENCE");
      check(u_bench.c_jobs_done[5] == 1, "JOB_END did not reach the context manager");
    end
  endtask

  // A STORE of a handle that was never loaded fails its binding.
  // An unmapped source in context 6 and a degree or prime mismatch in context 7, each with its own
  // fault code.
  task automatic binding_error;
    begin
      setup("binding_error");
      u_bench.add_begin(6, 16, job);
      u_bench.add_op(6, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, a);
      u_bench.add_op(6, `LMF_OP_STORE, 0, 10, 0, 9, 0, 0, b);
      u_bench.add_op(6, `LMF_OP_LOAD, 0, 10, 2, 0, 0, 0, c);
      u_bench.add_op(6, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, d);
      u_bench.add_begin(7, 16, job);
      u_bench.add_op(7, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, e);
      u_bench.add_op(7, `LMF_OP_STORE, 0, 10, 0, 1, 0, 0, f);
      u_bench.add_op(7, `LMF_OP_LOAD, 0, 10, 2, 0, 0, 0, g);
      u_bench.add_op(7, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, h);
      u_bench.s_bind_param[f] = 1;
      go;
      finish_test;
      check(u_bench.c_last_code[6] == `LMF_FAULT_UNMAPPED,
            "unmapped source without its own fault code");
      check(u_bench.c_last_code[7] == `LMF_FAULT_PARAM, "no parameter fault");
      check(u_bench.s_state[b] == 4, "entry not failed at binding");
      check(u_bench.s_state[f] == 4, "mismatched entry not failed at binding");
      check(u_bench.s_ret_cycle[b] < 0, "failed binding was retired");
      check(u_bench.s_ret_cycle[f] < 0, "mismatched binding was retired");
      check(u_bench.c_kills[6] == 1, "context 6 not killed");
      check(u_bench.c_kills[7] == 1, "context 7 not killed");
    end
  endtask

  // One failing entry per context, each with its own fault code.
  task automatic fault_codes;
    begin
      setup("fault_codes");
      u_bench.kill_delay = 40;
      u_bench.add_begin(7, 16, job);
      u_bench.add_op(7, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, a);
      u_bench.add_op(7, `LMF_OP_NTT_FWD, 0, 10, 2, 1, 0, 0, b);
      u_bench.s_force[b][0] = `LMF_ST_RESIDUE;
      u_bench.s_force[b][1] = `LMF_ST_RESIDUE;
      u_bench.add_op(7, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, k);
      u_bench.add_begin(8, 16, job);
      u_bench.add_op(8, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, a);
      u_bench.add_op(8, `LMF_OP_ADD, 0, 10, 2, 1, 1, 0, c);
      u_bench.s_force[c][0] = `LMF_ST_UNCORR;
      u_bench.add_op(8, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, k);
      u_bench.add_begin(9, 16, job);
      u_bench.add_op(9, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, d);
      u_bench.s_force[d][0] = `LMF_ST_BUSERR;
      u_bench.add_op(9, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, k);
      u_bench.add_begin(10, 16, job);
      u_bench.add_op(10, `LMF_OP_KEY_LOAD, 0, 10, 1, 0, 0, 0, e);
      u_bench.s_force[e][0] = `LMF_ST_BUSERR;
      u_bench.add_op(10, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, k);
      u_bench.add_begin(11, 16, job);
      u_bench.add_op(11, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, a);
      u_bench.add_op(11, `LMF_OP_NTT_INV, 0, 10, 2, 1, 0, 0, f);
      u_bench.s_force[f][0] = `LMF_ST_BUSERR;
      u_bench.add_op(11, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, k);
      u_bench.add_begin(12, 16, job);
      u_bench.add_op(12, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, a);
      u_bench.add_op(12, `LMF_OP_STORE, 0, 10, 0, 1, 0, 0, g);
      u_bench.s_force[g][0] = `LMF_ST_ADDR;
      u_bench.add_op(12, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, k);
      go;
      finish_test;
      check(u_bench.c_last_code[7] == `LMF_FAULT_RESIDUE, "second residue failure code");
      check(u_bench.s_reissue_cycle[b] > 0, "no reissue before the second failure");
      check(u_bench.c_last_code[8] == `LMF_FAULT_UNCORR, "uncorrectable code");
      check(u_bench.c_last_code[9] == `LMF_FAULT_DATA_BUS, "data bus code");
      check(u_bench.c_last_code[10] == `LMF_FAULT_KEY_BUS, "key bus code");
      check(u_bench.c_last_code[11] == `LMF_FAULT_TWIDDLE, "twiddle code");
      check(u_bench.c_last_code[12] == `LMF_FAULT_ADDR, "address code");
      for (h = 7; h <= 12; h = h + 1) begin
        check(u_bench.c_flt_count[h] == 1, "not exactly one fault report");
        check(u_bench.c_kills[h] == 1, "context not killed");
      end
      // a failing completion retires at once, not at the kill
      check(u_bench.s_ret_cycle[b] < u_bench.c_kill_cycle[7], "second failure waited for the kill");
      check(u_bench.s_ret_cycle[c] < u_bench.c_kill_cycle[8], "failure waited for the kill");
      check(u_bench.s_ret_cycle[d] < u_bench.c_kill_cycle[9], "failure waited for the kill");
      check(u_bench.s_ret_cycle[e] < u_bench.c_kill_cycle[10], "failure waited for the kill");
      check(u_bench.s_ret_cycle[f] < u_bench.c_kill_cycle[11], "failure waited for the kill");
      check(u_bench.s_ret_cycle[g] < u_bench.c_kill_cycle[12], "failure waited for the kill");
    end
  endtask

  // An uncorrectable twiddle word is retried once like a residue failure, and the status of the
  // failing reissue picks the code.
  task automatic twiddle_codes;
    begin
      setup("twiddle_codes");
      u_bench.kill_delay = 40;
      u_bench.add_begin(1, 16, job);
      u_bench.add_op(1, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, a);
      u_bench.add_op(1, `LMF_OP_NTT_FWD, 0, 10, 2, 1, 0, 0, b);
      u_bench.s_force[b][0] = `LMF_ST_TWIDDLE;
      u_bench.s_force[b][1] = `LMF_ST_TWIDDLE;
      u_bench.add_op(1, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, k);
      u_bench.add_begin(2, 16, job);
      u_bench.add_op(2, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, a);
      u_bench.add_op(2, `LMF_OP_NTT_FWD, 0, 10, 2, 1, 0, 0, c);
      u_bench.s_force[c][0] = `LMF_ST_TWIDDLE;
      u_bench.s_force[c][1] = `LMF_ST_CLEAN;
      u_bench.add_op(2, `LMF_OP_STORE, 0, 10, 0, 2, 0, 0, d);
      u_bench.add_op(2, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, k);
      u_bench.add_begin(3, 16, job);
      u_bench.add_op(3, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, a);
      u_bench.add_op(3, `LMF_OP_NTT_INV, 0, 10, 2, 1, 0, 0, e);
      u_bench.s_force[e][0] = `LMF_ST_RESIDUE;
      u_bench.s_force[e][1] = `LMF_ST_TWIDDLE;
      u_bench.add_op(3, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, k);
      u_bench.add_begin(4, 16, job);
      u_bench.add_op(4, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, a);
      u_bench.add_op(4, `LMF_OP_NTT_FWD, 0, 10, 2, 1, 0, 0, f);
      u_bench.s_force[f][0] = `LMF_ST_TWIDDLE;
      u_bench.s_force[f][1] = `LMF_ST_RESIDUE;
      u_bench.add_op(4, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, k);
      go;
      finish_test;
      check(u_bench.c_last_code[1] == `LMF_FAULT_TWIDDLE, "second twiddle failure code");
      check(u_bench.c_last_code[3] == `LMF_FAULT_TWIDDLE, "twiddle failure on the reissue code");
      check(u_bench.c_last_code[4] == `LMF_FAULT_RESIDUE, "residue failure on the reissue code");
      check(u_bench.c_flt_count[2] == 0, "fault after a clean reissue");
      check(u_bench.s_commit[c] == 1, "clean reissue did not commit");
      check(u_bench.s_issue_cycle[d] > u_bench.s_ret_cycle[c], "STORE read before the retry");
      check(u_bench.s_reissue_cycle[b] > 0, "no reissue after a twiddle failure");
      check(u_bench.s_reissue_cycle[c] > 0, "no reissue after a twiddle failure");
      check(u_bench.s_reissue_cycle[e] > 0, "no reissue after a residue failure");
      check(u_bench.s_reissue_cycle[f] > 0, "no reissue after a twiddle failure");
      for (h = 1; h <= 4; h = h + 1) begin
        if (h != 2) begin
          check(u_bench.c_flt_count[h] == 1, "not exactly one fault report");
          check(u_bench.c_kills[h] == 1, "context not killed");
        end
      end
    end
  endtask

  // A clean completion and a first residue failure that arrive in the cycle the kill starts.
  task automatic completion_meets_kill;
    begin
      setup("completion_meets_kill");
      u_bench.add_begin(13, 16, job);
      u_bench.add_op(13, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, a);
      u_bench.s_lat[a][0] = 40;
      u_bench.add_op(13, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, k);
      u_bench.add_begin(14, 16, job);
      u_bench.add_op(14, `LMF_OP_KEY_LOAD, 0, 10, 1, 0, 0, 0, b);
      u_bench.s_lat[b][0]   = 120;
      u_bench.s_force[b][0] = `LMF_ST_RESIDUE;
      u_bench.add_op(14, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, k);
      go;
      wait_for(a, 50);
      wait_for(b, 50);
      u_bench.kill_at[13] = u_bench.u_due[DMA][0];
      u_bench.kill_at[14] = u_bench.u_due[5][0];
      finish_test;
      check(u_bench.c_kill_cycle[13] == u_bench.s_cpl_cycle[a] - 1, "kill and completion apart");
      check(u_bench.c_kill_cycle[14] == u_bench.s_cpl_cycle[b] - 1, "kill and failure apart");
      check(u_bench.s_commit[a] == 0, "completion under kill committed");
      check(u_bench.s_reissue_cycle[b] < 0, "failure under kill reissued");
      check(u_bench.c_flt_count[13] == 0 && u_bench.c_flt_count[14] == 0, "fault under kill");
    end
  endtask

  // The port is occupied when an entry fails once, so it waits in the retry phase, and the kill
  // drops it there without a reissue.
  task automatic reissue_meets_kill;
    begin
      setup("reissue_meets_kill");
      u_bench.add_begin(15, 16, job);
      u_bench.add_op(15, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, a);
      u_bench.add_op(15, `LMF_OP_NTT_FWD, 0, 10, 2, 1, 0, 0, b);
      u_bench.s_lat[b][0]   = 40;
      u_bench.s_force[b][0] = `LMF_ST_RESIDUE;
      u_bench.add_op(15, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, k);
      go;
      wait_for(b, 50);
      u_bench.unit_hold[NTT] = 1;
      u_bench.add_begin(1, 16, job);
      u_bench.add_op(1, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, c);
      u_bench.add_op(1, `LMF_OP_NTT_FWD, 0, 10, 2, 1, 0, 0, d);
      limit = 0;
      while ((u_bench.s_cpl_cycle[b] < 0) && (limit < 200)) begin
        @(posedge clk);
        limit = limit + 1;
      end
      repeat (4) @(posedge clk);
      check(u_bench.iss_valid[NTT] && (u_bench.iss_tag[NTT*5+:5] == u_bench.s_tag[d]),
            "port not occupied by the other context");
      u_bench.kill_at[15] = u_bench.cycle + 1;
      repeat (20) @(posedge clk);
      u_bench.unit_hold[NTT] = 0;
      u_bench.add_op(1, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, k);
      finish_test;
      check(u_bench.s_reissue_cycle[b] < 0, "entry reissued into a kill");
      check(u_bench.s_commit[b] == 0, "killed entry committed");
      check(u_bench.c_flt_count[15] == 0, "first failure reported as a fault");
      check(u_bench.s_commit[d] == 1, "other context lost its NTT");
    end
  endtask

  // Two entries of one context complete in the same cycle, clean and then failing.
  task automatic two_completions;
    integer pass;
    begin
      for (pass = 0; pass < 2; pass = pass + 1) begin
        setup(pass ? "two_completions_failing" : "two_completions_clean");
        u_bench.add_begin(2, 16, job);
        u_bench.add_op(2, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, a);
        u_bench.add_op(2, `LMF_OP_LOAD, 0, 10, 2, 0, 0, 0, b);
        u_bench.s_lat[b][0] = 30;
        u_bench.add_op(2, `LMF_OP_ADD, 0, 10, 3, 1, 2, 0, c);
        u_bench.s_lat[c][0] = 9;
        u_bench.add_op(2, `LMF_OP_AUTO_EVAL, 0, 10, 4, 2, 0, 0, d);
        u_bench.s_lat[d][0] = 9;
        if (pass) begin
          u_bench.s_force[c][0] = `LMF_ST_UNCORR;
          u_bench.s_force[d][0] = `LMF_ST_ADDR;
        end
        u_bench.add_op(2, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, k);
        go;
        finish_test;
        check(u_bench.s_cpl_cycle[c] == u_bench.s_cpl_cycle[d], "completions apart");
        check(u_bench.s_commit[c] == !pass && u_bench.s_commit[d] == !pass, "commit wrong");
        check(u_bench.c_flt_count[2] == pass, "fault count wrong");
      end
    end
  endtask

  // A reader of x is dispatched in the cycle that the writer of x leaves the window.
  integer sweep;
  integer probe_on;
  always @(posedge clk) begin
    if (probe_on && u_bench.u_dut.alloc && (u_bench.u_dut.retire_grant != 0) &&
        (u_bench.offer_seq >= 0)) begin
      for (k = 0; k < u_bench.slot_count; k = k + 1) begin
        if (u_bench.u_dut.retire_grant[k] && (u_bench.tag_seq[k] >= 0) &&
            (u_bench.s_ctx[u_bench.tag_seq[k]] == u_bench.s_ctx[u_bench.offer_seq]) &&
            u_bench.hazard(
                u_bench.tag_seq[k], u_bench.offer_seq
            ))
          hits = hits + 1;
      end
    end
  end

  task automatic dispatch_meets_retire;
    begin
      hits = 0;
      for (sweep = 0; sweep < 6; sweep = sweep + 1) begin
        setup("dispatch_meets_retire");
        u_bench.add_begin(3, 16, job);
        u_bench.add_op(3, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, a);
        u_bench.s_lat[a][0] = 10;
        go;
        probe_on = 1;
        limit = 0;
        while ((u_bench.s_cpl_cycle[a] < 0) && (limit < 100)) begin
          @(posedge clk);
          limit = limit + 1;
        end
        repeat (sweep) @(posedge clk);
        u_bench.add_op(3, `LMF_OP_STORE, 0, 10, 0, 1, 0, 0, b);
        u_bench.add_op(3, `LMF_OP_FREE, 0, 10, 1, 0, 0, 0, c);
        u_bench.add_op(3, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, d);
        finish_test;
        probe_on = 0;
        check(u_bench.s_commit[b] == 1, "reader did not commit");
      end
      if (hits == 0) begin
        $display("FAIL dispatch_meets_retire: the sweep never hit the same cycle");
        failed_tests = failed_tests + 1;
      end
    end
  endtask

  // Eight entries fill a context's credit, and four such contexts fill the window.
  task automatic full_window;
    integer ctx;
    integer n;
    begin
      setup("full_window");
      u_bench.unit_hold[DMA] = 1;
      for (ctx = 0; ctx < 4; ctx = ctx + 1) begin
        u_bench.add_begin(ctx, 64, job);
        for (n = 0; n < 10; n = n + 1) u_bench.add_op(ctx, `LMF_OP_LOAD, 0, 10, n, 0, 0, 0, a);
        u_bench.add_op(ctx, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, a);
      end
      go;
      repeat (60) @(posedge clk);
      u_bench.add_begin(4, 64, job);
      u_bench.add_op(4, `LMF_OP_LOAD, 0, 10, 0, 0, 0, 0, a);
      u_bench.add_op(4, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, a);
      repeat (20) @(posedge clk);
      check(u_bench.u_dut.slot_valid == 32'hffff_ffff, "window not full");
      check(u_bench.disp_valid && !u_bench.disp_ready, "dispatch taken into a full window");
      n = 0;
      check(u_bench.c_window[4] == 0 && u_bench.sb_ctx_credit[4], "fifth context got a slot");
      for (ctx = 0; ctx < 4; ctx = ctx + 1) begin
        if (u_bench.c_window[ctx] == 8) begin
          n = n + 1;
          check(!u_bench.sb_ctx_credit[ctx], "credit shown for a full context");
        end
      end
      check(n == 4, "not four full contexts");
      u_bench.unit_hold[DMA] = 0;
      finish_test;
    end
  endtask

  // Four contexts fill the window behind held loads, and a fifth context's LOAD is offered with
  // no slot free. Its kill is acknowledged without a slot: the offered LOAD is taken and dropped,
  // and the held contexts still hold their 32 entries.
  task automatic kill_full_window;
    integer ctx;
    integer n;
    integer dropped;
    begin
      setup("kill_full_window");
      u_bench.unit_hold[DMA] = 1;
      for (ctx = 0; ctx < 4; ctx = ctx + 1) begin
        u_bench.add_begin(ctx, 64, job);
        for (n = 0; n < 10; n = n + 1) u_bench.add_op(ctx, `LMF_OP_LOAD, 0, 10, n, 0, 0, 0, a);
        u_bench.add_op(ctx, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, a);
      end
      go;
      repeat (60) @(posedge clk);
      u_bench.add_begin(4, 64, job);
      u_bench.add_op(4, `LMF_OP_LOAD, 0, 10, 0, 0, 0, 0, b);
      u_bench.add_op(4, `LMF_OP_STORE, 0, 10, 0, 0, 0, 0, c);
      u_bench.add_op(4, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, d);
      repeat (20) @(posedge clk);
      check(u_bench.u_dut.slot_valid == 32'hffff_ffff, "window not full");
      check(u_bench.disp_valid && !u_bench.disp_ready, "offered LOAD not waiting for a slot");
      dropped = u_bench.n_disp_dropped;
      u_bench.kill_at[4] = u_bench.cycle + 1;
      limit = 0;
      while ((u_bench.c_kills[4] == 0) && (limit < 40)) begin
        @(posedge clk);
        limit = limit + 1;
      end
      check(u_bench.c_ack_cycle[4] >= 0, "kill not acknowledged with the window full");
      check(u_bench.c_ack_cycle[4] - u_bench.c_kill_cycle[4] <= 8, "kill acknowledged late");
      check(u_bench.n_disp_dropped == dropped + 1, "offered LOAD not dropped");
      check(u_bench.s_state[b] == u_bench.S_DROPPED, "offered LOAD reached the window");
      check(u_bench.u_dut.slot_valid == 32'hffff_ffff, "held contexts lost an entry");
      u_bench.unit_hold[DMA] = 0;
      finish_test;
      check(u_bench.c_jobs_done[0] == 1 && u_bench.c_jobs_done[3] == 1, "held jobs did not end");
    end
  endtask

  // The DMA unit takes nothing while a LOAD of context 4 sits in its offer register. The kill of 4
  // withdraws the offer and is acknowledged at once, and the port then offers context 0's LOAD.
  task automatic kill_offered_entry;
    begin
      setup("kill_offered_entry");
      u_bench.unit_hold[DMA] = 1;
      u_bench.add_begin(4, 32, job);
      u_bench.add_op(4, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, a);
      u_bench.add_op(4, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, b);
      go;
      repeat (20) @(posedge clk);
      u_bench.add_begin(0, 32, job);
      u_bench.add_op(0, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, c);
      u_bench.add_op(0, `LMF_OP_LOAD, 0, 10, 2, 0, 0, 0, d);
      u_bench.add_op(0, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, e);
      repeat (20) @(posedge clk);
      offered = u_bench.iss_uop[DMA*`LMF_UOP_W+:`LMF_UOP_W];
      check(u_bench.iss_valid[DMA] && (`LMF_UOP_CTX(offered) == 4), "LOAD of context 4 not offered");
      u_bench.kill_at[4] = u_bench.cycle + 1;
      limit = 0;
      while ((u_bench.c_kills[4] == 0) && (limit < 40)) begin
        @(posedge clk);
        limit = limit + 1;
      end
      check(u_bench.c_ack_cycle[4] >= 0, "kill held by an offer that the unit does not take");
      check(u_bench.c_ack_cycle[4] - u_bench.c_kill_cycle[4] <= 8, "kill acknowledged late");
      check(u_bench.s_issue_cycle[a] < 0, "withdrawn LOAD reached the unit");
      check(u_bench.s_ret_cycle[a] >= 0 && u_bench.s_commit[a] == 0, "withdrawn LOAD not dropped");
      repeat (4) @(posedge clk);
      offered = u_bench.iss_uop[DMA*`LMF_UOP_W+:`LMF_UOP_W];
      check(u_bench.iss_valid[DMA] && (`LMF_UOP_CTX(offered) == 0),
            "LOAD of context 0 not offered after the kill");
      u_bench.unit_hold[DMA] = 0;
      finish_test;
      check(u_bench.c_jobs_done[0] == 1, "other context did not finish");
      check(u_bench.s_commit[c] == 1 && u_bench.s_commit[d] == 1, "other context lost a commit");
    end
  endtask

  // =====================================================================
  // PROTOCOL MODEL COUNTEREXAMPLES
  // =====================================================================
  // A context is killed one cycle after its writer was bound, while the memory manager applies
  // retires late. The writer leaves through a discarding retire pulse before kill_ack, and the
  // release finds every page back.
  task automatic sb_cex_close_discard;
    begin
      setup("sb_cex_close_discard");
      u_bench.ret_delay = 30;
      u_bench.add_begin(0, 8, job);
      u_bench.add_op(0, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, a);
      u_bench.s_lat[a][0] = 40;
      u_bench.add_op(0, `LMF_OP_NTT_FWD, 0, 10, 2, 1, 0, 0, b);
      u_bench.add_op(0, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, c);
      go;
      limit = 0;
      while ((u_bench.s_bind_cycle[a] < 0) && (limit < 50)) begin
        @(posedge clk);
        limit = limit + 1;
      end
      u_bench.kill_at[0] = u_bench.cycle + 1;
      finish_test;
      check(u_bench.s_commit[a] == 0 && u_bench.s_commit[b] == 0, "killed writers committed");
      check(u_bench.s_ret_cycle[a] <= u_bench.c_ack_cycle[0], "discard after kill_ack");
      check(u_bench.s_ret_cycle[b] <= u_bench.c_ack_cycle[0], "discard after kill_ack");
      check(u_bench.c_kills[0] == 1, "context not released after the kill");
    end
  endtask

  // FREE a right behind LOAD a, with the commit applied late by the memory manager. FREE is sent
  // after the commit and finds a mapped.
  task automatic sb_cex_free_after_commit;
    begin
      setup("sb_cex_free_after_commit");
      u_bench.ret_delay = 20;
      u_bench.add_begin(0, 8, job);
      u_bench.add_op(0, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, a);
      u_bench.add_op(0, `LMF_OP_FREE, 0, 10, 1, 0, 0, 0, b);
      u_bench.add_op(0, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, c);
      u_bench.add_op(0, `LMF_OP_FREE, 0, 10, 1, 0, 0, 0, d);
      u_bench.add_op(0, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, e);
      go;
      finish_test;
      check(u_bench.s_ret_cycle[b] > u_bench.s_ret_cycle[a], "FREE sent before the commit");
      check(u_bench.s_ret_cycle[d] > u_bench.s_ret_cycle[c], "FREE sent before the commit");
      check(u_bench.s_commit[b] && u_bench.s_commit[d], "FREE did not commit");
      check(u_bench.c_jobs_done[0] == 1, "job did not end");
    end
  endtask

  // A job declared with 1 page runs LOAD a, FREE a, LOAD a while the first commit is applied late.
  // The second LOAD waits and the job completes.
  task automatic sb_cex_quota_waw;
    begin
      setup("sb_cex_quota_waw");
      u_bench.ret_delay = 20;
      u_bench.add_begin(0, 1, job);
      u_bench.add_op(0, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, a);
      u_bench.add_op(0, `LMF_OP_FREE, 0, 10, 1, 0, 0, 0, b);
      u_bench.add_op(0, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, c);
      u_bench.add_op(0, `LMF_OP_STORE, 0, 10, 0, 1, 0, 0, d);
      u_bench.add_op(0, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, e);
      go;
      finish_test;
      check(u_bench.c_flt_count[0] == 0, "quota fault on a job within its peak");
      check(u_bench.s_rsv_asks[c] >= 2, "second LOAD never waited");
      check(u_bench.c_jobs_done[0] == 1, "job did not end");
    end
  endtask

  // A job declared with 2 pages runs LOAD a three times while the release engine is slow and busy
  // with another context's pages. The third LOAD waits for the credit and the job completes.
  task automatic sb_cex_quota_release;
    integer n;
    begin
      setup("sb_cex_quota_release");
      u_bench.release_period = 12;
      u_bench.add_begin(1, 8, job);
      for (n = 0; n < 6; n = n + 1) u_bench.add_op(1, `LMF_OP_KEY_LOAD, 0, 10, n, 0, 0, 0, h);
      u_bench.add_op(1, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, h);
      go;
      limit = 0;
      while ((u_bench.c_phase[1] != 3) && (limit < 500)) begin
        @(posedge clk);
        limit = limit + 1;
      end
      u_bench.add_begin(0, 2, job);
      u_bench.add_op(0, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, a);
      u_bench.add_op(0, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, b);
      u_bench.s_lat[b][0] = 20;
      u_bench.add_op(0, `LMF_OP_LOAD, 0, 10, 1, 0, 0, 0, c);
      u_bench.add_op(0, `LMF_OP_JOB_END, 0, 10, 0, 0, 0, 0, d);
      finish_test;
      check(u_bench.c_flt_count[0] == 0, "quota fault during a release");
      check(u_bench.n_held_answers > 0, "no answer waited for the release engine");
      check(u_bench.s_rsv_asks[c] >= 2, "third LOAD never waited");
      check(u_bench.c_jobs_done[0] == 1 && u_bench.c_jobs_done[1] == 1, "jobs did not end");
    end
  endtask

  // =====================================================================
  // SEQUENCE
  // =====================================================================
  initial begin
    seed = 7;
    a = $urandom(seed);
    failed_tests = 0;
    probe_on = 0;
    hits = 0;
    test_name = "reset";
    repeat (3) @(posedge clk);

    free_behind_stalled_reader;
    free_behind_inflight_writer;
    ntt_retry_younger_writer;
    inplace_ntt_retry;
    inplace_mac_retry;
    quota_exact_peak;
    quota_under_declared;
    kill_issued_and_unissued;
    three_issues;
    fence_order;
    binding_error;
    fault_codes;
    twiddle_codes;
    completion_meets_kill;
    reissue_meets_kill;
    two_completions;
    dispatch_meets_retire;
    full_window;
    kill_full_window;
    kill_offered_entry;
    sb_cex_close_discard;
    sb_cex_free_after_commit;
    sb_cex_quota_waw;
    sb_cex_quota_release;
    report;

    if ((failed_tests == 0) && (u_bench.errors == 0)) $display("PASS sb_directed");
    else $display("FAIL sb_directed %0d cases, %0d errors", failed_tests, u_bench.errors);
    $finish;
  end

endmodule
