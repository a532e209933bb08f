// Reliability unit against models of the reporting units, the owner lookup and the kill acknowledges.
`include "lmf_defs.vh"

module tb_rel;

  localparam CTXS = 16;
  localparam UNITS = 10;
  localparam CPL_PORTS = 6;
  localparam SOURCES = 13;
  localparam LOG_DEPTH = 32;
  localparam TABLE_PAGES = 2048;
  localparam OWN_LATENCY = 2;
  localparam MAX_LOG = 8192;
  localparam WATCHDOG_CYCLES = 200000;
  localparam RANDOM_CYCLES = 9000;
  localparam RANDOM_ROUND = 1500;
  localparam SETTLE = 24;  // cycles after the last event before the log is compared exactly
  localparam KILL_START = 3;  // report to kill_valid when nothing else is queued
  localparam KILL_FINISH = 2;  // every acknowledge to kill_done

  // REGISTER MAP
  localparam [15:0] A_STATUS = 16'h0100;
  localparam [15:0] A_ENTRY = 16'h0104;
  localparam [15:0] A_INFO = 16'h0108;
  localparam [15:0] A_TIME = 16'h010C;
  localparam [15:0] A_POP = 16'h0110;
  localparam [15:0] A_COUNT = 16'h0140;
  localparam [15:0] A_CTX_BASE = 16'h1000;
  localparam [15:0] A_FAULT_CLEAR = 16'h0054;

  // LOG STREAMS
  localparam S_CTX = 0;
  localparam S_CMD = 1;
  localparam S_SB = 2;
  localparam S_MMU = 3;
  localparam S_SCRUB = 4;
  localparam S_WDOG = 5;
  localparam S_FATAL = 6;

  // completion tap ports
  localparam P_MAU = 0;
  localparam P_NTT = 1;
  localparam P_PERM = 2;
  localparam P_SCALE = 3;
  localparam P_DMA = 4;
  localparam P_KEY = 5;

  reg clk = 1'b0;
  integer cycle = 0;
  integer errors = 0;

  always #5 clk = !clk;

  // DUT PORTS
  reg                    rst_n = 1'b0;
  reg                    reg_wr_valid = 1'b0;
  reg                    reg_rd_valid = 1'b0;
  reg  [           15:0] reg_addr = 16'd0;
  reg  [           31:0] reg_wdata = 32'd0;
  wire [           31:0] reg_rdata;
  wire                   rel_fatal;
  reg  [       CTXS-1:0] job_active = {CTXS{1'b0}};
  reg  [    CTXS*32-1:0] wdog_budget = {(CTXS * 32) {1'b0}};
  reg                    ctx_flt_valid = 1'b0;
  reg  [            3:0] ctx_flt_ctx = 4'd0;
  reg  [            7:0] ctx_flt_code = 8'd0;
  reg  [           31:0] ctx_flt_info = 32'd0;
  reg                    cmd_fault_valid = 1'b0;
  reg  [            3:0] cmd_fault_ctx = 4'd0;
  reg  [            7:0] cmd_fault_code = 8'd0;
  reg  [           31:0] cmd_fault_info = 32'd0;
  reg                    sb_flt_valid = 1'b0;
  reg  [            3:0] sb_flt_ctx = 4'd0;
  reg  [            7:0] sb_flt_code = 8'd0;
  reg  [           31:0] sb_flt_info = 32'd0;
  reg  [  CPL_PORTS-1:0] cpl_valid_units = {CPL_PORTS{1'b0}};
  reg  [CPL_PORTS*3-1:0] cpl_status_units = {(CPL_PORTS * 3) {1'b0}};
  reg                    mmu_flt_valid = 1'b0;
  reg  [            3:0] mmu_flt_ctx = 4'd0;
  reg  [            7:0] mmu_flt_code = 8'd0;
  reg  [           31:0] mmu_flt_info = 32'd0;
  reg                    mmu_fatal = 1'b0;
  wire                   own_req_valid;
  wire [           10:0] own_req_page;
  reg                    own_rsp_valid = 1'b0;
  reg  [            3:0] own_rsp_ctx = 4'd0;
  reg                    own_rsp_committed = 1'b0;
  reg                    own_rsp_owned = 1'b0;
  reg                    spm_evt_corrected = 1'b0;
  reg                    scrub_err_valid = 1'b0;
  reg  [           10:0] scrub_err_page = 11'd0;
  reg                    twid_bus_err = 1'b0;
  reg  [            1:0] dma_bus_err = 2'b00;
  reg                    key_bus_err = 1'b0;
  wire                   kill_valid;
  wire [            3:0] kill_ctx;
  wire [            7:0] kill_code;
  reg  [      UNITS-1:0] kill_ack_units = {UNITS{1'b0}};
  wire                   kill_done;
  wire [     CTXS-1:0]   fault_wait;

  lmf_rel_top dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_wr_valid     (reg_wr_valid),
      .reg_rd_valid     (reg_rd_valid),
      .reg_addr         (reg_addr),
      .reg_wdata        (reg_wdata),
      .reg_rdata        (reg_rdata),
      .rel_fatal        (rel_fatal),
      .job_active       (job_active),
      .wdog_budget      (wdog_budget),
      .ctx_flt_valid    (ctx_flt_valid),
      .ctx_flt_ctx      (ctx_flt_ctx),
      .ctx_flt_code     (ctx_flt_code),
      .ctx_flt_info     (ctx_flt_info),
      .cmd_fault_valid  (cmd_fault_valid),
      .cmd_fault_ctx    (cmd_fault_ctx),
      .cmd_fault_code   (cmd_fault_code),
      .cmd_fault_info   (cmd_fault_info),
      .sb_flt_valid     (sb_flt_valid),
      .sb_flt_ctx       (sb_flt_ctx),
      .sb_flt_code      (sb_flt_code),
      .sb_flt_info      (sb_flt_info),
      .cpl_valid_units  (cpl_valid_units),
      .cpl_status_units (cpl_status_units),
      .mmu_flt_valid    (mmu_flt_valid),
      .mmu_flt_ctx      (mmu_flt_ctx),
      .mmu_flt_code     (mmu_flt_code),
      .mmu_flt_info     (mmu_flt_info),
      .mmu_fatal        (mmu_fatal),
      .own_req_valid    (own_req_valid),
      .own_req_page     (own_req_page),
      .own_rsp_valid    (own_rsp_valid),
      .own_rsp_ctx      (own_rsp_ctx),
      .own_rsp_committed(own_rsp_committed),
      .own_rsp_owned    (own_rsp_owned),
      .spm_evt_corrected(spm_evt_corrected),
      .scrub_err_valid  (scrub_err_valid),
      .scrub_err_page   (scrub_err_page),
      .twid_bus_err     (twid_bus_err),
      .dma_bus_err      (dma_bus_err),
      .key_bus_err      (key_bus_err),
      .kill_valid       (kill_valid),
      .kill_ctx         (kill_ctx),
      .kill_code        (kill_code),
      .kill_ack_units   (kill_ack_units),
      .kill_done        (kill_done),
      .fault_wait       (fault_wait)
  );

  task automatic fail(input string what);
    begin
      errors = errors + 1;
      if (errors <= 20) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  // =====================================================================
  // STIMULUS STAGING
  // =====================================================================
  // Any thread posts between a rising edge and the next falling edge. The falling edge drives
  // the posted values for one cycle, so everything posted together reaches the unit together.
  reg nx_rst_n = 1'b0;
  reg nx_wr = 1'b0;
  reg nx_rd = 1'b0;
  reg [15:0] nx_addr = 16'd0;
  reg [31:0] nx_wdata = 32'd0;
  reg [3:0] nx_valid = 4'd0;  // ctx, cmd, sb, mmu
  reg [3:0] nx_ctx[0:3];
  reg [7:0] nx_code[0:3];
  reg [31:0] nx_info[0:3];
  reg nx_scrub = 1'b0;
  reg [10:0] nx_scrub_page = 11'd0;
  reg nx_corrected = 1'b0;
  reg nx_twid_bus = 1'b0;
  reg [1:0] nx_dma_bus = 2'b00;
  reg nx_key_bus = 1'b0;
  reg nx_fatal = 1'b0;
  reg [CTXS*32-1:0] nx_budget = {(CTXS * 32) {1'b0}};
  reg [5:0] nx_cpl = 6'd0;
  reg [17:0] nx_cpl_status = 18'd0;
  reg [CTXS-1:0] job_run = {CTXS{1'b0}};
  integer job_left[0:CTXS-1];  // cycles of job_active left, negative runs until a kill

  task automatic post_fault(input integer stream, input [3:0] ctx, input [7:0] code,
                            input [31:0] info);
    begin
      if (nx_valid[stream]) fail($sformatf("stream %0d posted twice in one cycle", stream));
      nx_valid[stream] = 1'b1;
      nx_ctx[stream]   = ctx;
      nx_code[stream]  = code;
      nx_info[stream]  = info;
    end
  endtask

  task automatic post_scrub(input [10:0] page);
    begin
      nx_scrub      = 1'b1;
      nx_scrub_page = page;
    end
  endtask

  task automatic post_cpl(input integer port, input [2:0] status);
    begin
      nx_cpl[port] = 1'b1;
      nx_cpl_status[port*3+:3] = status;
    end
  endtask

  task automatic post_wr(input [15:0] addr, input [31:0] data);
    begin
      if (nx_wr || nx_rd) fail("two register accesses posted in one cycle");
      nx_wr    = 1'b1;
      nx_addr  = addr;
      nx_wdata = data;
    end
  endtask

  task automatic post_rd(input [15:0] addr);
    begin
      if (nx_wr || nx_rd) fail("two register accesses posted in one cycle");
      nx_rd   = 1'b1;
      nx_addr = addr;
    end
  endtask

  task automatic start_job(input integer ctx, input [31:0] budget, input integer cycles);
    begin
      nx_budget[ctx*32+:32] = budget;
      job_left[ctx] = cycles;
      job_run[ctx] = 1'b1;
    end
  endtask

  // =====================================================================
  // ACKNOWLEDGE AND OWNER MODELS
  // =====================================================================
  integer ack_max = 0;
  integer ack_glitch = 0;  // percent of kills in which one unit drops its acknowledge again
  reg ack_lag = 1'b0;
  integer ack_from[0:UNITS-1];
  integer glitch_unit = -1;
  integer glitch_from = 0;
  integer glitch_to = 0;
  reg kill_seen = 1'b0;

  reg owner_owned[0:TABLE_PAGES-1];
  reg owner_committed[0:TABLE_PAGES-1];
  reg [3:0] owner_ctx[0:TABLE_PAGES-1];
  integer lookup_due[0:15];
  reg [5:0] lookup_word[0:15];  // owned, committed, context
  integer lookup_head = 0;
  integer lookup_tail = 0;

  integer u;
  always @(negedge clk) begin
    // staged pulses
    rst_n <= nx_rst_n;
    reg_wr_valid <= nx_wr;
    reg_rd_valid <= nx_rd;
    reg_addr <= nx_addr;
    reg_wdata <= nx_wdata;
    ctx_flt_valid <= nx_valid[S_CTX];
    ctx_flt_ctx <= nx_ctx[S_CTX];
    ctx_flt_code <= nx_code[S_CTX];
    ctx_flt_info <= nx_info[S_CTX];
    cmd_fault_valid <= nx_valid[S_CMD];
    cmd_fault_ctx <= nx_ctx[S_CMD];
    cmd_fault_code <= nx_code[S_CMD];
    cmd_fault_info <= nx_info[S_CMD];
    sb_flt_valid <= nx_valid[S_SB];
    sb_flt_ctx <= nx_ctx[S_SB];
    sb_flt_code <= nx_code[S_SB];
    sb_flt_info <= nx_info[S_SB];
    mmu_flt_valid <= nx_valid[S_MMU];
    mmu_flt_ctx <= nx_ctx[S_MMU];
    mmu_flt_code <= nx_code[S_MMU];
    mmu_flt_info <= nx_info[S_MMU];
    scrub_err_valid <= nx_scrub;
    scrub_err_page <= nx_scrub_page;
    spm_evt_corrected <= nx_corrected;
    twid_bus_err <= nx_twid_bus;
    dma_bus_err <= nx_dma_bus;
    key_bus_err <= nx_key_bus;
    mmu_fatal <= nx_fatal;
    wdog_budget <= nx_budget;
    cpl_valid_units <= nx_cpl;
    cpl_status_units <= nx_cpl_status;
    nx_wr = 1'b0;
    nx_rd = 1'b0;
    nx_valid = 4'd0;
    nx_scrub = 1'b0;
    nx_corrected = 1'b0;
    nx_twid_bus = 1'b0;
    nx_dma_bus = 2'b00;
    nx_key_bus = 1'b0;
    nx_cpl = 6'd0;

    // job_active drops when the context is killed, as in the context manager
    for (u = 0; u < CTXS; u = u + 1) begin
      if (!nx_rst_n || (kill_valid && (kill_ctx == u))) job_run[u] = 1'b0;
      if (job_run[u] && (job_left[u] == 0)) job_run[u] = 1'b0;
      if (job_run[u] && (job_left[u] > 0)) job_left[u] = job_left[u] - 1;
    end
    job_active <= job_run;

    // kill acknowledges with random delays, for the cycle about to start
    if (!kill_valid) begin
      // A unit with a registered acknowledge may still show it in the cycle after the kill.
      if (kill_seen && ack_lag && (($urandom % 2) == 0)) kill_ack_units <= {UNITS{1'b1}};
      else kill_ack_units <= {UNITS{1'b0}};
      kill_seen = 1'b0;
    end else begin
      if (!kill_seen) begin
        kill_seen = 1'b1;
        for (u = 0; u < UNITS; u = u + 1)
        ack_from[u] = cycle + (ack_max == 0 ? 0 : $urandom % (ack_max + 1));
        glitch_unit = -1;
        if (($urandom % 100) < ack_glitch) begin
          glitch_unit = $urandom % UNITS;
          glitch_from = ack_from[glitch_unit] + 1;
          glitch_to   = glitch_from + ($urandom % 4);
        end
      end
      for (u = 0; u < UNITS; u = u + 1) begin
        kill_ack_units[u] <= (cycle >= ack_from[u]) &&
            !((u == glitch_unit) && (cycle >= glitch_from) && (cycle <= glitch_to));
      end
    end

    // owner lookups answer in order after a fixed latency
    if (nx_rst_n && (lookup_head != lookup_tail) && (lookup_due[lookup_head%16] == cycle)) begin
      own_rsp_valid <= 1'b1;
      own_rsp_owned <= lookup_word[lookup_head%16][5];
      own_rsp_committed <= lookup_word[lookup_head%16][4];
      own_rsp_ctx <= lookup_word[lookup_head%16][3:0];
      lookup_head = lookup_head + 1;
    end else begin
      own_rsp_valid <= 1'b0;
      own_rsp_owned <= 1'b0;
      own_rsp_committed <= 1'b0;
      own_rsp_ctx <= 4'd0;
    end
    if (!nx_rst_n) lookup_head = lookup_tail;
  end

  // =====================================================================
  // REFERENCE MODEL
  // =====================================================================
  // Evaluated at every rising edge on the values the unit samples there.
  reg [31:0] now_m = 32'd0;
  reg m_down[0:CTXS-1];
  reg m_dead[0:CTXS-1];
  reg m_queued[0:CTXS-1];
  integer m_qcycle[0:CTXS-1];
  reg [7:0] m_qcode[0:CTXS-1];
  integer m_report[0:CTXS-1];  // report cycle of the fault that queued the context
  reg k_active = 1'b0;
  reg [3:0] k_ctx = 4'd0;
  reg [7:0] k_code = 8'd0;
  integer k_start = 0;
  integer k_acked = -1;
  integer last_done = -10;
  integer kills_total = 0;
  integer kills_of[0:CTXS-1];
  integer lat_min = 1 << 30;
  integer lat_max = 0;
  integer own_min = 1 << 30;
  integer own_max = 0;
  integer wait_max = 0;  // acknowledge wait plus queueing behind earlier kills
  integer k_ready = 0;  // cycle the kill could have started with the sequencer free

  // expected log
  reg [3:0] l_src[0:MAX_LOG-1];
  reg [3:0] l_ctx[0:MAX_LOG-1];
  reg [7:0] l_code[0:MAX_LOG-1];
  reg l_fatal[0:MAX_LOG-1];
  reg [31:0] l_info[0:MAX_LOG-1];
  reg [31:0] l_time[0:MAX_LOG-1];
  integer l_head = 0;
  integer l_tail = 0;
  reg m_overflow = 1'b0;
  integer last_event = -100;
  reg loose_log = 1'b0;  // intake drops expected, entries are compared as a subsequence

  // counters with the events of the last three cycles
  reg [63:0] m_count[0:SOURCES-1];
  integer hist0[0:SOURCES-1];
  integer hist1[0:SOURCES-1];
  integer hist2[0:SOURCES-1];
  integer inc_now[0:SOURCES-1];

  // watchdogs
  integer run_len[0:CTXS-1];
  reg [31:0] run_budget[0:CTXS-1];
  reg run_fired[0:CTXS-1];
  integer expiries = 0;

  // scrubber reports waiting for their owner response
  reg [10:0] sq_page[0:15];
  reg [31:0] sq_time[0:15];
  integer sq_cycle[0:15];
  integer sq_req = 0;
  integer sq_rsp = 0;
  integer sq_tail = 0;

  // reads
  reg rd_pending = 1'b0;
  reg [31:0] rd_expect = 32'd0;
  reg rd_exact = 1'b0;
  reg [15:0] rd_addr_m = 16'd0;
  integer reads_checked = 0;
  integer reads_loose = 0;
  reg fatal_seen_m = 1'b0;
  integer m_fatal_cycle = 0;
  integer loose_pos = 0;

  integer i;
  integer s;

  task automatic model_reset;
    begin
      for (i = 0; i < CTXS; i = i + 1) begin
        m_down[i] = 1'b0;
        m_dead[i] = 1'b0;
        m_queued[i] = 1'b0;
        run_len[i] = 0;
        run_fired[i] = 1'b0;
        run_budget[i] = 32'd0;
      end
      for (s = 0; s < SOURCES; s = s + 1) begin
        m_count[s] = 64'd0;
        hist0[s]   = 0;
        hist1[s]   = 0;
        hist2[s]   = 0;
      end
      k_active = 1'b0;
      k_acked = -1;
      last_done = -10;
      l_head = 0;
      l_tail = 0;
      m_overflow = 1'b0;
      sq_req = 0;
      sq_rsp = 0;
      sq_tail = 0;
      rd_pending = 1'b0;
      fatal_seen_m = 1'b0;
      now_m = 32'd0;
      last_event = -100;
    end
  endtask

  task automatic count_event(input integer source);
    begin
      inc_now[source] = inc_now[source] + 1;
    end
  endtask

  // One log event, and one fault for the kill queue when is_fault is set.
  task automatic log_event(input [3:0] src, input [3:0] ctx, input [7:0] code, input fatal,
                           input [31:0] info, input [31:0] stamp, input is_fault, input integer x);
    begin
      last_event = x;
      if (((l_tail - l_head) < LOG_DEPTH) || loose_log) begin
        l_src[l_tail%MAX_LOG] = src;
        l_ctx[l_tail%MAX_LOG] = ctx;
        l_code[l_tail%MAX_LOG] = code;
        l_fatal[l_tail%MAX_LOG] = fatal;
        l_info[l_tail%MAX_LOG] = info;
        l_time[l_tail%MAX_LOG] = stamp;
        l_tail = l_tail + 1;
      end else begin
        m_overflow = 1'b1;
      end
      if (is_fault && !m_down[ctx]) begin
        m_down[ctx]   = 1'b1;
        m_queued[ctx] = 1'b1;
        m_qcycle[ctx] = x;
        m_qcode[ctx]  = code;
        m_report[ctx] = x;
      end
    end
  endtask

  // Twiddle faults are the streamer's, whichever unit completes them.
  function automatic [3:0] sb_source(input [31:0] info, input [7:0] code);
    begin
      case (info[21:20])
        2'd1: sb_source = `LMF_SRC_MMU;
        2'd0: begin
          case (info[15:12])
            4'd1: sb_source = `LMF_SRC_MAU;
            4'd2: sb_source = `LMF_SRC_NTT;
            4'd3: sb_source = `LMF_SRC_PERM;
            4'd4: sb_source = `LMF_SRC_SCALE;
            4'd5: sb_source = `LMF_SRC_DMA;
            4'd6: sb_source = `LMF_SRC_KEY;
            default: sb_source = `LMF_SRC_SB;
          endcase
          if (code == `LMF_FAULT_TWIDDLE) sb_source = `LMF_SRC_KEY;
        end
        default: sb_source = `LMF_SRC_SB;
      endcase
    end
  endfunction

  function automatic [31:0] visible_count(input integer source);
    reg [63:0] value;
    begin
      value = m_count[source] - hist0[source] - hist1[source] - hist2[source];
      visible_count = (value > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : value[31:0];
    end
  endfunction

  // Expected read data for a read sampled now. Log reads are exact only once the log has settled.
  task automatic expect_read(input [15:0] addr, input integer x);
    reg [31:0] value;
    reg        settled;
    begin
      value = 32'd0;
      settled = !loose_log && (x - last_event > SETTLE);
      rd_exact = 1'b1;
      if (addr[15:8] == 8'h01) begin
        case (addr[7:2])
          6'h00: begin
            value = {m_overflow, 25'd0, 6'(l_tail - l_head)};
            rd_exact = settled;
          end
          6'h01: begin
            if (l_tail != l_head)
              value = {
                1'b1,
                l_fatal[l_head%MAX_LOG],
                6'd0,
                l_code[l_head%MAX_LOG],
                4'd0,
                l_ctx[l_head%MAX_LOG],
                4'd0,
                l_src[l_head%MAX_LOG]
              };
            rd_exact = settled;
          end
          6'h02: begin
            if (l_tail != l_head) value = l_info[l_head%MAX_LOG];
            rd_exact = settled;
          end
          6'h03: begin
            if (l_tail != l_head) value = l_time[l_head%MAX_LOG];
            rd_exact = settled;
          end
          default: begin
            if ((addr[7:2] >= 6'h10) && (addr[7:2] < 6'h10 + SOURCES))
              value = visible_count(addr[7:2] - 6'h10);
          end
        endcase
      end
      rd_expect  = value;
      rd_addr_m  = addr;
      rd_pending = 1'b1;
    end
  endtask

  integer x;
  integer best;
  integer lat;
  always @(posedge clk) begin
    x = cycle;
    if (!rst_n) begin
      if (kill_valid || kill_done || own_req_valid || (reg_rdata != 32'd0) || rel_fatal)
        fail("output active during reset");
      model_reset();
    end else begin
      for (s = 0; s < SOURCES; s = s + 1) inc_now[s] = 0;

      // read data of the previous cycle
      if (rd_pending) begin
        if (rd_exact) begin
          reads_checked = reads_checked + 1;
          if (reg_rdata !== rd_expect)
            fail($sformatf(
                 "read 0x%04x gave 0x%08x, expected 0x%08x", rd_addr_m, reg_rdata, rd_expect));
        end else begin
          reads_loose = reads_loose + 1;
        end
        rd_pending = 1'b0;
      end else if (reg_rdata != 32'd0) begin
        fail("read data without a read");
      end

      // kill in progress
      if (k_active) begin
        if ((k_acked >= 0) && (x == k_acked + KILL_FINISH)) begin
          if (!kill_done || kill_valid)
            fail($sformatf("kill of context %0d not finished on time", k_ctx));
          k_active = 1'b0;
          m_dead[k_ctx] = 1'b1;
          last_done = x;
          lat = x - m_report[k_ctx];
          if (lat < lat_min) lat_min = lat;
          if (lat > lat_max) lat_max = lat;
          lat = (k_acked - k_start) + (k_start - k_ready);
          if (lat > wait_max) wait_max = lat;
          lat = x - m_report[k_ctx] - lat;
          if (lat < own_min) own_min = lat;
          if (lat > own_max) own_max = lat;
        end else begin
          if (!kill_valid || kill_done || (kill_ctx != k_ctx) || (kill_code != k_code))
            fail($sformatf(
                 "kill of context %0d code %02x expected, saw valid %0d ctx %0d code %02x done %0d",
                 k_ctx,
                 k_code,
                 kill_valid,
                 kill_ctx,
                 kill_code,
                 kill_done
                 ));
          if ((k_acked < 0) && (&kill_ack_units)) k_acked = x;
        end
      end else begin
        best = -1;
        if (x >= last_done + 1) begin
          for (i = 0; i < CTXS; i = i + 1) begin
            if (m_queued[i] && (m_qcycle[i] <= x - KILL_START)) begin
              if ((best < 0) || (m_qcycle[i] < m_qcycle[best])) best = i;
            end
          end
        end
        if (best >= 0) begin
          k_active = 1'b1;
          k_ctx = best;
          k_code = m_qcode[best];
          k_start = x;
          k_ready = m_qcycle[best] + KILL_START;
          k_acked = (&kill_ack_units) ? x : -1;
          m_queued[best] = 1'b0;
          kills_total = kills_total + 1;
          kills_of[best] = kills_of[best] + 1;
          if (!kill_valid || (kill_ctx != k_ctx) || (kill_code != k_code))
            fail($sformatf(
                 "kill of context %0d code %02x should start, saw valid %0d ctx %0d code %02x",
                 k_ctx,
                 k_code,
                 kill_valid,
                 kill_ctx,
                 kill_code
                 ));
        end else if (kill_valid || (kill_done && (last_done != x))) begin
          fail($sformatf("unexpected kill of context %0d", kill_ctx));
        end
      end

      // A queued context shows fault_wait from the second cycle after its report until the
      // cycle of its kill_done.
      for (i = 0; i < CTXS; i = i + 1) begin
        if (fault_wait[i] != (m_down[i] && !m_dead[i] && (x >= m_report[i] + 2))) begin
          fail($sformatf("fault_wait of context %0d is %0d", i, fault_wait[i]));
        end
      end

      // fault clears
      if (reg_wr_valid && (reg_addr[15:12] == 4'h1) && (reg_addr[7:0] == A_FAULT_CLEAR[7:0]) && reg_wdata[0]) begin
        if (m_dead[reg_addr[11:8]]) begin
          m_dead[reg_addr[11:8]] = 1'b0;
          m_down[reg_addr[11:8]] = 1'b0;
        end
      end

      // faults in stream order
      if (ctx_flt_valid) begin
        log_event((ctx_flt_code == `LMF_FAULT_ABORT) ? `LMF_SRC_HOST : `LMF_SRC_CTX, ctx_flt_ctx,
                  ctx_flt_code, 1'b0, ctx_flt_info, now_m, 1'b1, x);
        if (ctx_flt_code != `LMF_FAULT_ABORT) count_event(`LMF_SRC_CTX);
      end
      if (cmd_fault_valid) begin
        log_event(`LMF_SRC_CMD, cmd_fault_ctx, cmd_fault_code, 1'b0, cmd_fault_info, now_m, 1'b1,
                  x);
        count_event(`LMF_SRC_CMD);
      end
      if (sb_flt_valid) begin
        log_event(sb_source(sb_flt_info, sb_flt_code), sb_flt_ctx, sb_flt_code, 1'b0, sb_flt_info, now_m, 1'b1,
                  x);
        if (sb_flt_info[21:20] == 2'd2) count_event(`LMF_SRC_SB);
        if (sb_flt_info[21:20] == 2'd1) count_event(`LMF_SRC_MMU);
      end
      if (mmu_flt_valid) begin
        log_event(`LMF_SRC_MMU, mmu_flt_ctx, mmu_flt_code, 1'b0, mmu_flt_info, now_m, 1'b1, x);
        count_event(`LMF_SRC_MMU);
      end
      if (own_rsp_valid) begin
        if (sq_rsp >= sq_req) begin
          fail("owner response without a lookup");
        end else begin
          if (own_rsp_owned && own_rsp_committed)
            log_event(`LMF_SRC_SPM, own_rsp_ctx, `LMF_FAULT_UNCORR, 1'b0, {21'd0, sq_page[sq_rsp%16]
                      }, sq_time[sq_rsp%16], 1'b1, x);
          sq_rsp = sq_rsp + 1;
        end
      end

      // watchdogs
      for (i = 0; i < CTXS; i = i + 1) begin
        if (run_len[i] == 1) begin
          run_budget[i] = wdog_budget[i*32+:32];
          run_fired[i]  = 1'b0;
        end
        if ((run_len[i] >= 1) && (run_budget[i] != 0) && (run_len[i] == run_budget[i]) && !run_fired[i]) begin
          run_fired[i] = 1'b1;
          expiries = expiries + 1;
          log_event(`LMF_SRC_REL, i[3:0], `LMF_FAULT_WATCHDOG, 1'b0, 32'd0, now_m, 1'b1, x);
          count_event(`LMF_SRC_REL);
        end
        run_len[i] = job_active[i] ? run_len[i] + 1 : 0;
      end

      if (mmu_fatal && !fatal_seen_m) begin
        fatal_seen_m  = 1'b1;
        m_fatal_cycle = x;
        log_event(`LMF_SRC_MMU, 4'd0, `LMF_FAULT_CTRL_ECC, 1'b1, 32'd0, now_m, 1'b0, x);
        count_event(`LMF_SRC_MMU);
      end
      if (rel_fatal !== (fatal_seen_m && (x >= m_fatal_cycle + 2)))
        fail("rel_fatal does not follow the first fatal report");

      // events that are only counted
      if (spm_evt_corrected) count_event(`LMF_SRC_SPM);
      if (twid_bus_err) count_event(`LMF_SRC_KEY);
      if (key_bus_err) count_event(`LMF_SRC_KEY);
      if (dma_bus_err[0]) count_event(`LMF_SRC_DMA);
      if (dma_bus_err[1]) count_event(`LMF_SRC_DMA);
      if (own_req_valid) begin
        if ((sq_req >= sq_tail) || (own_req_page != sq_page[sq_req%16]) || (x != sq_cycle[sq_req%16] + 1))
          fail($sformatf("owner lookup of page %0d not expected", own_req_page));
        sq_req = sq_req + 1;
      end else if (sq_req < sq_tail) begin
        fail("owner lookup missing");
        sq_req = sq_tail;
      end
      if (scrub_err_valid) begin
        count_event(`LMF_SRC_SPM);
        sq_page[sq_tail%16] = scrub_err_page;
        sq_time[sq_tail%16] = now_m;
        sq_cycle[sq_tail%16] = x;
        sq_tail = sq_tail + 1;
      end
      for (i = 0; i < CPL_PORTS; i = i + 1) begin
        if (cpl_valid_units[i]) begin
          case (i)
            P_DMA: ;
            P_KEY: if (cpl_status_units[i*3+:3] == `LMF_ST_RESIDUE) count_event(`LMF_SRC_KEY);
            P_NTT: begin
              if (cpl_status_units[i*3+:3] == `LMF_ST_RESIDUE) count_event(`LMF_SRC_NTT);
              if (cpl_status_units[i*3+:3] == `LMF_ST_TWIDDLE) count_event(`LMF_SRC_KEY);
            end
            default: if (cpl_status_units[i*3+:3] == `LMF_ST_RESIDUE) count_event(`LMF_SRC_MAU + i);
          endcase
        end
      end

      // counters, then writes that clear them
      for (s = 0; s < SOURCES; s = s + 1) begin
        hist2[s]   = hist1[s];
        hist1[s]   = hist0[s];
        hist0[s]   = inc_now[s];
        m_count[s] = m_count[s] + inc_now[s];
      end
      if (reg_wr_valid && (reg_addr[15:8] == 8'h01)) begin
        if ((reg_addr[7:2] >= 6'h10) && (reg_addr[7:2] < 6'h10 + SOURCES)) begin
          s = reg_addr[7:2] - 6'h10;
          m_count[s] = hist0[s] + hist1[s] + hist2[s];
        end
        if (reg_addr[7:2] == 6'h04) begin
          if (reg_wdata[0] && (l_tail != l_head)) l_head = l_head + 1;
          if (reg_wdata[31]) m_overflow = 1'b0;
        end
      end

      // expected read data, after this cycle's writes
      if (reg_rd_valid) expect_read(reg_addr, x);
    end

    // owner model takes the lookups
    if (rst_n && own_req_valid) begin
      lookup_due[lookup_tail%16] = x + OWN_LATENCY;
      lookup_word[lookup_tail%16] = {
        owner_owned[own_req_page], owner_committed[own_req_page], owner_ctx[own_req_page]
      };
      lookup_tail = lookup_tail + 1;
    end

    now_m = rst_n ? now_m + 32'd1 : 32'd0;
    cycle = cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog: simulation ran past %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
  end

  // =====================================================================
  // MAIN SEQUENCE HELPERS
  // =====================================================================
  task automatic tick(input integer n);
    integer k;
    begin
      for (k = 0; k < n; k = k + 1) @(posedge clk);
    end
  endtask

  function automatic [31:0] sb_info(input [1:0] cause, input [7:0] op, input [2:0] status,
                                    input [4:0] slot);
    begin
      sb_info = {10'd0, cause, 1'b0, status, op, 3'd0, slot};
    end
  endfunction

  task automatic reg_read(input [15:0] addr, output [31:0] data);
    begin
      post_rd(addr);
      @(posedge clk);
      @(negedge clk);
      data = reg_rdata;
      @(posedge clk);
    end
  endtask

  task automatic reg_write(input [15:0] addr, input [31:0] data);
    begin
      post_wr(addr, data);
      @(posedge clk);
    end
  endtask

  task automatic fault_clear(input integer ctx);
    begin
      reg_write(A_CTX_BASE + 16'h0100 * ctx + A_FAULT_CLEAR, 32'd1);
    end
  endtask

  function automatic model_busy;
    integer k;
    begin
      model_busy = k_active;
      for (k = 0; k < CTXS; k = k + 1) if (m_queued[k]) model_busy = 1'b1;
    end
  endfunction

  // The model is read at the falling edge, after the monitor has taken the rising one.
  task automatic wait_idle(input integer limit);
    integer waited;
    begin
      waited = 0;
      @(negedge clk);
      while ((model_busy() || (cycle - last_event <= SETTLE) || (lookup_head != lookup_tail)) && (waited < limit)) begin
        @(negedge clk);
        waited = waited + 1;
      end
      if (waited >= limit) fail("unit did not become idle");
      @(posedge clk);
    end
  endtask

  task automatic clear_dead;
    integer k;
    begin
      for (k = 0; k < CTXS; k = k + 1) if (m_dead[k]) fault_clear(k);
    end
  endtask

  // Read every held entry through the registers and pop it. The monitor checks each read.
  task automatic drain_log(output integer drained);
    reg [31:0] status;
    reg [31:0] word;
    integer k;
    begin
      reg_read(A_STATUS, status);
      drained = status[5:0];
      for (k = 0; k < drained; k = k + 1) begin
        reg_read(A_ENTRY, word);
        reg_read(A_INFO, word);
        reg_read(A_TIME, word);
        reg_write(A_POP, 32'd1);
      end
      reg_read(A_STATUS, status);
    end
  endtask

  task automatic read_counters;
    reg [31:0] word;
    integer k;
    begin
      for (k = 0; k < SOURCES; k = k + 1) reg_read(A_COUNT + 4 * k, word);
    end
  endtask

  task automatic reset_counters;
    integer k;
    begin
      for (k = 0; k < SOURCES; k = k + 1) reg_write(A_COUNT + 4 * k, 32'd0);
      reg_write(A_POP, 32'h8000_0000);
    end
  endtask

  task automatic expect_kills(input integer ctx, input integer count);
    begin
      if (kills_of[ctx] != count)
        fail($sformatf("context %0d killed %0d times, expected %0d", ctx, kills_of[ctx], count));
    end
  endtask

  task automatic zero_kills;
    integer k;
    begin
      for (k = 0; k < CTXS; k = k + 1) kills_of[k] = 0;
    end
  endtask

  task automatic wait_kill_of(input integer ctx, input integer limit);
    integer waited;
    begin
      waited = 0;
      while (!(kill_valid && (kill_ctx == ctx)) && (waited < limit)) begin
        @(posedge clk);
        waited = waited + 1;
      end
      if (waited >= limit) fail($sformatf("kill of context %0d never started", ctx));
    end
  endtask

  // =====================================================================
  // TEST SEQUENCE
  // =====================================================================
  integer n;
  integer k;
  integer drained;
  integer round;
  reg [31:0] word;
  reg [3:0] rc;

  initial begin
    for (k = 0; k < 4; k = k + 1) begin
      nx_ctx[k]  = 4'd0;
      nx_code[k] = 8'd0;
      nx_info[k] = 32'd0;
    end
    for (k = 0; k < CTXS; k = k + 1) begin
      job_left[k] = 0;
      kills_of[k] = 0;
    end
    for (k = 0; k < TABLE_PAGES; k = k + 1) begin
      owner_owned[k] = 1'b0;
      owner_committed[k] = 1'b0;
      owner_ctx[k] = 4'd0;
    end
    model_reset();

    tick(4);
    nx_rst_n = 1'b1;
    tick(4);

    // -----------------------------------------------------------------
    // several sources and contexts at once
    // -----------------------------------------------------------------
    ack_max = 30;
    post_fault(S_CTX, 4'd3, `LMF_FAULT_RING_BUS, 32'h0000_0033);
    post_fault(S_CMD, 4'd5, `LMF_FAULT_OPCODE, 32'h0000_0055);
    post_fault(S_SB, 4'd7, `LMF_FAULT_RESIDUE, sb_info(2'd0, `LMF_OP_MUL, `LMF_ST_RESIDUE, 5'd7));
    post_fault(S_MMU, 4'd3, `LMF_FAULT_CTRL_ECC, 32'h0000_0077);
    tick(1);
    post_fault(S_SB, 4'd1, `LMF_FAULT_DATA_BUS, sb_info(2'd0, `LMF_OP_LOAD, `LMF_ST_BUSERR, 5'd1));
    post_fault(S_CMD, 4'd9, `LMF_FAULT_HANDLE, 32'h0000_0099);
    post_fault(S_CTX, 4'd2, `LMF_FAULT_ABORT, 32'd0);
    tick(1);
    post_fault(S_MMU, 4'd11, `LMF_FAULT_CTRL_ECC, 32'h0000_0bbb);
    post_fault(S_SB, 4'd12, `LMF_FAULT_QUOTA, sb_info(2'd2, `LMF_OP_NTT_FWD, 3'd0, 5'd12));
    post_fault(S_CMD, 4'd3, `LMF_FAULT_PARAM, 32'h0000_0303);
    tick(1);
    post_fault(S_SB, 4'd13, `LMF_FAULT_PARAM, sb_info(2'd1, `LMF_OP_ADD, 3'd0, 5'd13));
    tick(1);

    // a fault for a context under kill, one for a queued context, and an early fault clear
    wait_kill_of(5, 2000);
    post_fault(S_CMD, 4'd5, `LMF_FAULT_ADDR, 32'h0000_5555);
    post_fault(S_SB, 4'd13, `LMF_FAULT_UNCORR, sb_info(2'd0, `LMF_OP_NTT_INV, `LMF_ST_UNCORR, 5'd3
               ));
    post_wr(A_CTX_BASE + 16'h0900 + A_FAULT_CLEAR, 32'd1);
    tick(1);
    wait_kill_of(9, 2000);
    fault_clear(9);
    wait_idle(4000);

    // a fault of a killed context before and after its clear
    post_fault(S_MMU, 4'd3, `LMF_FAULT_CTRL_ECC, 32'h0000_3333);
    tick(3);
    fault_clear(3);
    post_fault(S_CTX, 4'd3, `LMF_FAULT_RING_BUS, 32'h0000_3334);
    fault_clear(9);
    post_fault(S_CMD, 4'd9, `LMF_FAULT_OPCODE, 32'h0000_9999);
    tick(1);
    wait_idle(4000);
    expect_kills(3, 2);
    expect_kills(9, 2);
    expect_kills(5, 1);
    expect_kills(13, 1);
    expect_kills(1, 1);
    expect_kills(2, 1);
    expect_kills(7, 1);
    expect_kills(11, 1);
    expect_kills(12, 1);
    expect_kills(4, 0);
    drain_log(drained);
    if (drained != 16) fail($sformatf("burst phase logged %0d entries, expected 16", drained));
    read_counters();
    clear_dead();
    reset_counters();
    $display("burst: %0d kills, %0d log entries", kills_total, drained);

    // -----------------------------------------------------------------
    // watchdogs
    // -----------------------------------------------------------------
    zero_kills();
    ack_max = 5;
    n = expiries;
    start_job(0, 32'd50, 30);
    start_job(1, 32'd40, -1);
    start_job(2, 32'd0, 200);
    start_job(3, 32'd1, -1);
    start_job(4, 32'd60, -1);
    start_job(5, 32'd60, -1);
    start_job(6, 32'd80, 80);
    start_job(8, 32'd80, 79);
    start_job(7, 32'd70, -1);
    tick(3);
    nx_budget[7*32+:32] = 32'd5;  // read at admission, so this change is not seen
    tick(300);
    for (k = 0; k < CTXS; k = k + 1) job_run[k] = 1'b0;
    wait_idle(2000);
    expect_kills(0, 0);
    expect_kills(1, 1);
    expect_kills(2, 0);
    expect_kills(3, 1);
    expect_kills(4, 1);
    expect_kills(5, 1);
    expect_kills(6, 1);
    expect_kills(7, 1);
    expect_kills(8, 0);
    if (expiries - n != 6) fail($sformatf("%0d watchdog expiries, expected 6", expiries - n));
    drain_log(drained);
    read_counters();
    clear_dead();
    reset_counters();
    $display("watchdog: %0d expiries", expiries - n);

    // -----------------------------------------------------------------
    // scrubber errors on committed, uncommitted and free pages
    // -----------------------------------------------------------------
    zero_kills();
    ack_max = 10;
    owner_owned[10] = 1'b1;
    owner_committed[10] = 1'b1;
    owner_ctx[10] = 4'd4;
    owner_owned[11] = 1'b1;
    owner_committed[11] = 1'b0;
    owner_ctx[11] = 4'd6;
    owner_owned[12] = 1'b0;
    owner_committed[12] = 1'b0;
    owner_ctx[12] = 4'd0;
    owner_owned[13] = 1'b1;
    owner_committed[13] = 1'b1;
    owner_ctx[13] = 4'd2;
    owner_owned[14] = 1'b1;
    owner_committed[14] = 1'b1;
    owner_ctx[14] = 4'd4;
    owner_owned[2047] = 1'b1;
    owner_committed[2047] = 1'b0;
    owner_ctx[2047] = 4'd15;
    for (k = 10; k < 15; k = k + 1) begin
      post_scrub(k[10:0]);
      nx_corrected = (k % 2) == 0;
      tick(1);
    end
    post_scrub(11'd2047);
    tick(1);
    wait_idle(2000);
    expect_kills(4, 1);
    expect_kills(2, 1);
    expect_kills(6, 0);
    expect_kills(15, 0);
    drain_log(drained);
    if (drained != 3) fail($sformatf("scrubber phase logged %0d entries, expected 3", drained));
    read_counters();
    clear_dead();
    reset_counters();
    $display("scrubber: 6 reports, %0d logged", drained);

    // -----------------------------------------------------------------
    // counters, sources and the log through the registers
    // -----------------------------------------------------------------
    zero_kills();
    ack_max = 0;
    for (k = 0; k < CPL_PORTS; k = k + 1) begin
      post_cpl(k, `LMF_ST_RESIDUE);
      tick(1);
      post_cpl(k, `LMF_ST_BUSERR);
      tick(1);
      post_cpl(k, `LMF_ST_CLEAN);
      tick(1);
      post_cpl(k, `LMF_ST_UNCORR);
      tick(1);
    end
    post_cpl(P_MAU, `LMF_ST_RESIDUE);
    post_cpl(P_NTT, `LMF_ST_RESIDUE);
    post_cpl(P_KEY, `LMF_ST_RESIDUE);
    tick(1);

    // an uncorrectable twiddle word is the streamer's event, also beside a key event
    post_cpl(P_NTT, `LMF_ST_TWIDDLE);
    tick(1);
    post_cpl(P_NTT, `LMF_ST_TWIDDLE);
    post_cpl(P_KEY, `LMF_ST_RESIDUE);
    tick(1);
    post_fault(S_SB, 4'd0, `LMF_FAULT_RESIDUE, sb_info(2'd0, `LMF_OP_MUL, `LMF_ST_RESIDUE, 5'd0));
    tick(1);
    post_fault(S_SB, 4'd0, `LMF_FAULT_RESIDUE, sb_info(2'd0, `LMF_OP_NTT_FWD, `LMF_ST_RESIDUE, 5'd1
               ));
    tick(1);
    post_fault(S_SB, 4'd0, `LMF_FAULT_UNCORR, sb_info(2'd0, `LMF_OP_AUTO_EVAL, `LMF_ST_UNCORR, 5'd2
               ));
    tick(1);
    post_fault(S_SB, 4'd0, `LMF_FAULT_UNCORR, sb_info(2'd0, `LMF_OP_DECOMP, `LMF_ST_UNCORR, 5'd3));
    tick(1);
    post_fault(S_SB, 4'd0, `LMF_FAULT_DATA_BUS, sb_info(2'd0, `LMF_OP_STORE, `LMF_ST_BUSERR, 5'd4));
    tick(1);
    post_fault(S_SB, 4'd0, `LMF_FAULT_KEY_BUS, sb_info(2'd0, `LMF_OP_KEY_LOAD, `LMF_ST_BUSERR, 5'd5
               ));
    tick(1);
    post_fault(S_SB, 4'd0, `LMF_FAULT_ABORT, sb_info(2'd0, `LMF_OP_JOB_END, `LMF_ST_ABORTED, 5'd6));
    post_fault(S_CTX, 4'd1, `LMF_FAULT_ABORT, 32'd0);
    tick(1);
    nx_fatal = 1'b1;
    tick(1);
    tick(4);
    if (!rel_fatal) fail("rel_fatal not set by a fatal report");
    nx_fatal = 1'b0;
    wait_idle(2000);
    if (!rel_fatal) fail("rel_fatal did not stay set");
    read_counters();
    drain_log(drained);
    if (drained != 9) fail($sformatf("source phase logged %0d entries, expected 9", drained));

    // twiddle faults: one error response on a fill ends the NTT operations of contexts 2 and 3, and
    // a twiddle word of context 4 is uncorrectable again on the reissue
    clear_dead();
    reset_counters();
    nx_twid_bus = 1'b1;
    tick(1);
    post_cpl(P_NTT, `LMF_ST_BUSERR);
    tick(1);
    post_cpl(P_NTT, `LMF_ST_BUSERR);
    post_fault(S_SB, 4'd2, `LMF_FAULT_TWIDDLE, sb_info(2'd0, `LMF_OP_NTT_FWD, `LMF_ST_BUSERR, 5'd7));
    tick(1);
    post_fault(S_SB, 4'd3, `LMF_FAULT_TWIDDLE, sb_info(2'd0, `LMF_OP_NTT_FWD, `LMF_ST_BUSERR, 5'd8));
    tick(1);
    post_cpl(P_NTT, `LMF_ST_TWIDDLE);
    tick(1);
    post_fault(S_SB, 4'd4, `LMF_FAULT_TWIDDLE, sb_info(2'd0, `LMF_OP_NTT_INV, `LMF_ST_TWIDDLE, 5'd9));
    tick(1);
    wait_idle(2000);
    reg_read(A_COUNT + 4 * `LMF_SRC_KEY, word);
    if (word != 32'd2) fail($sformatf("streamer counter holds %0d after two twiddle events", word));
    reg_read(A_COUNT + 4 * `LMF_SRC_NTT, word);
    if (word != 32'd0) fail($sformatf("NTT counter holds %0d after twiddle events only", word));
    for (k = 2; k < 5; k = k + 1) begin
      reg_read(A_ENTRY, word);
      if ((word[31] != 1'b1) || (word[3:0] != `LMF_SRC_KEY) || (word[11:8] != k) || (word[23:16] != `LMF_FAULT_TWIDDLE))
        fail($sformatf("twiddle fault of context %0d logged as 0x%08x", k, word));
      reg_write(A_POP, 32'd1);
    end
    reg_read(A_STATUS, word);
    if (word[5:0] != 6'd0) fail($sformatf("%0d entries left after the twiddle faults", word[5:0]));
    read_counters();
    clear_dead();
    reset_counters();

    // bursts answered with an error: read and write pulses of the data DMA in one cycle count
    // twice, a key burst pulse counts beside a twiddle one, and completions with a bus error
    // count nothing of their own
    wait_idle(2000);
    nx_dma_bus = 2'b11;
    nx_key_bus = 1'b1;
    nx_twid_bus = 1'b1;
    tick(1);
    @(negedge clk);
    nx_dma_bus = 2'b01;
    post_cpl(P_DMA, `LMF_ST_BUSERR);
    post_cpl(P_KEY, `LMF_ST_BUSERR);
    tick(8);
    wait_idle(2000);
    reg_read(A_COUNT + 4 * `LMF_SRC_DMA, word);
    if (word != 32'd3) fail($sformatf("data DMA counter holds %0d after three error bursts", word));
    reg_read(A_COUNT + 4 * `LMF_SRC_KEY, word);
    if (word != 32'd2) fail($sformatf("streamer counter holds %0d after two error bursts", word));
    read_counters();
    clear_dead();
    reset_counters();

    // counter saturation, from a value deposited near the top
    @(negedge clk);
    dut.u_count.g_counter[8].count_reg = 32'hFFFF_FFFD;
    m_count[8] = 64'hFFFF_FFFD;
    @(posedge clk);
    for (k = 0; k < 4; k = k + 1) begin
      post_cpl(P_MAU, `LMF_ST_RESIDUE);
      tick(1);
    end
    tick(6);
    reg_read(A_COUNT + 4 * 8, word);
    if (word != 32'hFFFF_FFFF) fail($sformatf("MAU counter did not saturate, 0x%08x", word));
    reg_write(A_COUNT + 4 * 8, 32'd5);
    tick(4);
    reg_read(A_COUNT + 4 * 8, word);
    if (word != 32'd0) fail("counter write did not clear");

    // a clear meets events of the same and nearby cycles
    for (k = 0; k < 6; k = k + 1) begin
      post_cpl(P_NTT, `LMF_ST_RESIDUE);
      if (k == 3) post_wr(A_COUNT + 4 * 9, 32'd0);
      tick(1);
    end
    tick(6);
    reg_read(A_COUNT + 4 * 9, word);
    if (word != 32'd5) fail($sformatf("clear among events left %0d, expected 5", word));

    // log overflow: 40 faults of contexts that are already down
    clear_dead();
    reset_counters();
    post_fault(S_CTX, 4'd8, `LMF_FAULT_RING_BUS, 32'd0);
    tick(1);
    wait_idle(2000);
    for (k = 0; k < 40; k = k + 1) begin
      post_fault(k % 4, 4'd8, 8'h01 + k[7:0] % 8'h0e, 32'h1000 + k);
      tick(1 + k % 2);
    end
    wait_idle(2000);
    reg_read(A_STATUS, word);
    if (word != 32'h8000_0020) fail($sformatf("full log status 0x%08x", word));
    drain_log(drained);
    if (drained != 32) fail($sformatf("drained %0d of a full log", drained));
    reg_read(A_STATUS, word);
    if (word != 32'h8000_0000) fail("overflow lost after draining");
    reg_write(A_POP, 32'h8000_0001);
    reg_read(A_STATUS, word);
    if (word != 32'd0) fail("overflow not cleared");
    read_counters();

    // intake overflow: four streams reporting every cycle
    loose_log = 1'b1;
    for (k = 0; k < 12; k = k + 1) begin
      post_fault(S_CTX, 4'd8, `LMF_FAULT_RING_BUS, 32'h2000 + k);
      post_fault(S_CMD, 4'd8, `LMF_FAULT_OPCODE, 32'h3000 + k);
      post_fault(S_SB, 4'd8, `LMF_FAULT_QUOTA, sb_info(2'd2, 8'h00, 3'd0, k[4:0]));
      post_fault(S_MMU, 4'd8, `LMF_FAULT_CTRL_ECC, 32'h4000 + k);
      tick(1);
    end
    wait_idle(2000);
    reg_read(A_STATUS, word);
    if (!word[31]) fail("intake drops did not set OVERFLOW");
    n = word[5:0];
    loose_pos = l_head;
    for (k = 0; k < n; k = k + 1) begin
      reg_read(A_INFO, word);
      while ((loose_pos < l_tail) && (l_info[loose_pos%MAX_LOG] != word)) loose_pos = loose_pos + 1;
      if (loose_pos >= l_tail)
        fail($sformatf("log entry 0x%08x out of order after intake drops", word));
      loose_pos = loose_pos + 1;
      reg_write(A_POP, 32'd1);
    end
    l_head = l_tail;
    reg_write(A_POP, 32'h8000_0000);
    $display("intake overflow: %0d of 48 entries kept", n);
    read_counters();
    loose_log  = 1'b0;
    last_event = cycle;
    wait_idle(200);
    read_counters();
    reg_read(16'h0114, word);
    reg_read(16'h0174, word);
    reg_read(16'h01FC, word);
    reg_read(16'h0000, word);
    reg_read(A_CTX_BASE + A_FAULT_CLEAR, word);
    clear_dead();
    reset_counters();

    // -----------------------------------------------------------------
    // random traffic
    // -----------------------------------------------------------------
    zero_kills();
    ack_glitch = 20;
    ack_lag = 1'b1;
    for (round = 0; round < RANDOM_CYCLES / RANDOM_ROUND; round = round + 1) begin
      for (n = 0; n < RANDOM_ROUND; n = n + 1) begin
        if (n % 100 == 0) ack_max = $urandom % 40;
        if ($urandom % 24 == 0)
          post_fault(S_CTX, $urandom, ($urandom % 2) ? `LMF_FAULT_ABORT : `LMF_FAULT_RING_BUS,
                     $urandom);
        if ($urandom % 24 == 0) post_fault(S_CMD, $urandom, 8'h06 + $urandom % 3, $urandom);
        if ($urandom % 24 == 0)
          post_fault(S_SB, $urandom, 8'h01 + $urandom % 11, sb_info(
                     $urandom % 3, 8'(($urandom % 8) << 4), $urandom, $urandom));
        if ($urandom % 32 == 0) post_fault(S_MMU, $urandom, `LMF_FAULT_CTRL_ECC, $urandom);
        if ($urandom % 64 == 0) begin
          k = $urandom % 32;
          owner_owned[k] = $urandom;
          owner_committed[k] = $urandom;
          owner_ctx[k] = $urandom;
          post_scrub(($urandom % 40));
        end
        if ($urandom % 8 == 0) nx_corrected = 1'b1;
        for (k = 0; k < CPL_PORTS; k = k + 1) if ($urandom % 6 == 0) post_cpl(k, $urandom % 6);
        if ($urandom % 40 == 0) begin
          k = $urandom % CTXS;
          if (!job_run[k] && !m_down[k])
            start_job(k, 1 + $urandom % 300, ($urandom % 2) ? -1 : $urandom % 400);
        end
        if ($urandom % 12 == 0) begin
          k = $urandom % CTXS;
          if (m_dead[k]) post_wr(A_CTX_BASE + 16'h0100 * k + A_FAULT_CLEAR, 32'd1);
          else if ($urandom % 4 == 0) post_wr(A_CTX_BASE + 16'h0100 * k + A_FAULT_CLEAR, 32'd1);
        end else if ($urandom % 20 == 0) begin
          post_rd(A_COUNT + 4 * ($urandom % SOURCES));
        end
        tick(1);
      end
      for (k = 0; k < CTXS; k = k + 1) job_run[k] = 1'b0;
      wait_idle(6000);
      drain_log(drained);
      read_counters();
      reg_write(A_POP, 32'h8000_0000);
      clear_dead();
      $display("random round %0d: %0d kills so far, %0d entries drained", round, kills_total,
               drained);
    end
    ack_glitch = 0;
    ack_lag = 1'b0;

    // -----------------------------------------------------------------
    // reset during a kill, then a register access in the first cycle after it
    // -----------------------------------------------------------------
    reset_counters();
    ack_max = 60;
    post_fault(S_CTX, 4'd1, `LMF_FAULT_RING_BUS, 32'd1);
    post_fault(S_CMD, 4'd2, `LMF_FAULT_OPCODE, 32'd2);
    post_fault(S_SB, 4'd3, `LMF_FAULT_RESIDUE, sb_info(2'd0, `LMF_OP_MUL, `LMF_ST_RESIDUE, 5'd3));
    tick(1);
    start_job(6, 32'd500, -1);
    wait_kill_of(1, 200);
    tick(3);
    if (!kill_valid) fail("kill ended before the reset");
    nx_rst_n = 1'b0;
    tick(1);
    for (k = 0; k < CTXS; k = k + 1) job_run[k] = 1'b0;
    tick(3);
    nx_rst_n = 1'b1;
    post_rd(A_STATUS);
    @(posedge clk);
    @(negedge clk);
    if (reg_rdata != 32'd0) fail("status not zero in the first read after reset");
    @(posedge clk);
    reg_read(A_COUNT + 4 * `LMF_SRC_CTX, word);
    if (word != 32'd0) fail("counter not zero after reset");
    tick(20);
    if (kill_valid) fail("a kill survived the reset");
    zero_kills();
    ack_max = 3;
    post_fault(S_SB, 4'd1, `LMF_FAULT_RESIDUE, sb_info(2'd0, `LMF_OP_MUL, `LMF_ST_RESIDUE, 5'd3));
    tick(1);
    wait_idle(500);
    expect_kills(1, 1);
    drain_log(drained);
    if (drained != 1) fail("log after reset not as expected");

    tick(10);
    $display("kills %0d, fault report to kill_done %0d to %0d cycles", kills_total, lat_min,
             lat_max);
    $display(
        "  waiting for acknowledges and earlier kills at most %0d cycles, own latency %0d to %0d cycles",
        wait_max, own_min, own_max);
    $display("register reads checked %0d, %0d taken while the log was filling", reads_checked,
             reads_loose);
    if (errors == 0) $display("PASS tb_rel");
    else $display("FAIL tb_rel: %0d errors", errors);
    $finish;
  end

endmodule
