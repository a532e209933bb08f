// Scratchpad against a memory model: random traffic on every port, injected upsets, scrubbing and resets.
`include "lmf_defs.vh"

module tb_spm #(
    parameter LANES = 8,
    parameter PAGES = 64
);

  localparam PORTS = `LMF_SPM_PORTS;
  localparam BANKS = `LMF_BANKS;
  localparam BANK_W = `LMF_BANK_W;
  localparam PAGE_W = `LMF_PAGE_W;
  localparam LANE_W = `LMF_LANE_W;
  localparam CODE_W = `LMF_CODE_W;
  localparam WORDS = BANKS * PAGES * LANES;
  localparam RD_LATENCY = `LMF_SPM_RD_LATENCY;
  localparam WR_LATENCY = `LMF_SPM_WR_LATENCY;
  localparam SLOTS = 8;
  localparam AHEAD_ROWS = 48;  // window ahead of the patrol for idle upsets
  localparam MODEL_W = 33;  // poison and data

  // Limits stated in the specification
  localparam FAIR_WAIT = PORTS;  // refused cycles of a held request
  localparam SCRUB_WAIT = 256;  // cycles a scrubber request waits at most
  localparam INIT_CYCLES = PAGES;

  localparam WATCHDOG_CYCLES = 200000;
`ifdef VERILATOR
  localparam TRAFFIC = 3000;  // cycles of each random phase
`else
  localparam TRAFFIC = 1000;  // Icarus takes about 3 ms a cycle under full traffic
`endif
  localparam SEED = 20261;

  localparam [PORTS-1:0] WRITE_PORTS = (1 << `LMF_SPM_P_MAU_WR) | (1 << `LMF_SPM_P_NTT_WR)
      | (1 << `LMF_SPM_P_PERM_WR) | (1 << `LMF_SPM_P_SCALE_WR) | (1 << `LMF_SPM_P_DMA_WR)
      | (1 << `LMF_SPM_P_KEY_WR);
  localparam PERM = `LMF_SPM_P_PERM_WR;

  // CLOCK AND DUT
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  reg  [             PORTS-1:0] req_valid;
  reg  [      PORTS*BANK_W-1:0] req_bank;
  reg  [      PORTS*PAGE_W-1:0] req_page;
  reg  [       PORTS*LANES-1:0] req_wen;
  reg  [PORTS*LANES*LANE_W-1:0] req_wdata;
  reg  [      LANES*PAGE_W-1:0] lane_page;
  wire [             PORTS-1:0] req_ready;
  wire [             PORTS-1:0] rsp_valid;
  wire [PORTS*LANES*LANE_W-1:0] rsp_rdata;
  wire [             PORTS-1:0] wr_err;
  wire                          init_done;
  wire                          evt_corrected;
  wire                          scrub_err_valid;
  wire [            PAGE_W-1:0] scrub_err_page;

  lmf_spm_top #(
      .LANES(LANES),
      .PAGES(PAGES)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .spm_req_valid    (req_valid),
      .spm_req_ready    (req_ready),
      .spm_req_write    (WRITE_PORTS),
      .spm_req_bank     (req_bank),
      .spm_req_page     (req_page),
      .spm_req_wen      (req_wen),
      .spm_req_wdata    (req_wdata),
      .spm_rsp_valid    (rsp_valid),
      .spm_rsp_rdata    (rsp_rdata),
      .spm_wr_err       (wr_err),
      .perm_wr_lane_page(lane_page),
      .spm_init_done    (init_done),
      .spm_evt_corrected(evt_corrected),
      .scrub_err_valid  (scrub_err_valid),
      .scrub_err_page   (scrub_err_page)
  );

  // STATE
  integer cycle = 0;
  integer errors = 0;
  integer dummy;
  integer seed;

  reg [MODEL_W-1:0] model[0:WORDS-1];
  reg [PORTS-1:0] accepted;
  reg [BANKS-1:0] bank_used;  // any access granted on the bank in the last cycle
  integer reset_cycle;  // first cycle with rst_n high
  reg init_seen;

  reg exp_rd_valid[0:PORTS*SLOTS-1];
  reg [LANES*MODEL_W-1:0] exp_rd_data[0:PORTS*SLOTS-1];
  integer exp_rd_row[0:PORTS*SLOTS-1];  // bank and page, for messages
  reg exp_wr_valid[0:PORTS*SLOTS-1];
  reg exp_wr_err[0:PORTS*SLOTS-1];
  reg exp_scrub_valid[0:SLOTS-1];
  reg exp_scrub_err[0:SLOTS-1];
  reg [PAGE_W-1:0] exp_scrub_page[0:SLOTS-1];
  reg [3:0] single_hit_history;
  integer wait_cycles[0:PORTS-1];
  integer scrub_wait;
  reg scrub_read_now;  // the scrubber was granted a patrol read in the last cycle
  integer scrub_read_bank;
  integer scrub_read_page;
  integer scrub_write_cycle[0:BANKS-1];
  integer accept_cycle[0:PORTS-1];

  // stimulus knobs
  reg random_on = 1'b0;
  integer load = 0;  // percent of cycles a free port asks
  integer hot_bank_pct = 30;
  integer window_pct = 70;
  integer window_base = 0;
  integer hot_bank = 0;
  integer bad_residue_pct = 0;
  integer poison_pct = 0;
  integer inject_pct = 0;

  // coverage counts
  integer reads_checked = 0;
  integer writes_seen = 0;
  integer wr_err_seen = 0;
  integer poison_reads = 0;
  integer poison_upsets_written = 0;  // poison bit on a word whose residue matches
  integer corrected_events = 0;
  integer scrub_errors_seen = 0;
  integer max_wait = 0;
  integer singles_injected = 0;
  integer doubles_injected = 0;
  integer perm_split_writes = 0;
  integer races_cancelled = 0;
  integer resets_done = 0;
  integer scrub_reads = 0;
  integer scrub_writes = 0;

  // The patrol walks the banks of a page, then the next page.
  function integer patrol_row(input integer unused);
    patrol_row = dut.u_scrub.page_reg * BANKS + dut.u_scrub.bank_reg;
  endfunction

  function integer word_index(input integer bank, input integer page, input integer lane);
    word_index = (bank * PAGES + page) * LANES + lane;
  endfunction

  function [6:0] residue_of(input [31:0] value);
    residue_of = value % 127;
  endfunction

  // UPSETS
  // Each slice holds one upset at a time, flipped into the word stored in its RAM. The upset stays
  // armed until the word is written again or the slice is reset, since the scrubber's init then
  // rewrites every row. A hit is a read of the upset word, seen in the decoder's cycle.
  reg inject_toggle = 1'b0;
  integer inject_lane;
  integer inject_bank;
  reg [PAGE_W-1:0] inject_page;
  reg [CODE_W-1:0] inject_mask;
  reg [1:0] slice_kind[0:LANES*BANKS-1];
  wire [LANES*BANKS-1:0] slice_armed;
  reg [LANES*BANKS-1:0] injected_slices;
  wire [LANES*BANKS-1:0] slice_single_hit;

  `define SPM_SLICE dut.g_lane[gl].u_lane.g_bank[gb].u_slice
  `define SPM_MACRO `SPM_SLICE.u_ram.g_macros.g_bank[0].g_slice[0].g_2048x39.u_macro
  genvar gl, gb;
  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_lane
      for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_bank
        reg armed = 1'b0;
        reg hit_reg = 1'b0;
        reg [PAGE_W-1:0] upset_page;

        // The slice RAM is held in flops up to 4,096 bits and in one fakeram7_2048x39 above that.
        if (PAGES * CODE_W <= 4096) begin : g_flops
          always @(inject_toggle) begin
            if (inject_lane == gl && inject_bank == gb) begin
              upset_page = inject_page;
              armed = 1'b1;
              `SPM_SLICE.u_ram.g_flops.memory[inject_page] =
                  `SPM_SLICE.u_ram.g_flops.memory[inject_page] ^ inject_mask;
            end
          end
        end else begin : g_macro
          always @(inject_toggle) begin
            if (inject_lane == gl && inject_bank == gb) begin
              upset_page = inject_page;
              armed = 1'b1;
              `SPM_MACRO.memory[inject_page] = `SPM_MACRO.memory[inject_page] ^ inject_mask;
            end
          end
        end

        always @(posedge clk) begin
          hit_reg <= rst_n && armed && `SPM_SLICE.ram_en && !`SPM_SLICE.ram_we
              && (`SPM_SLICE.request_addr_reg == upset_page);
          if (!rst_n || (`SPM_SLICE.ram_we && (`SPM_SLICE.request_addr_reg == upset_page)))
            armed <= 1'b0;
        end

        assign slice_armed[gl*BANKS+gb] = armed;
        assign slice_single_hit[gl*BANKS+gb] = hit_reg && (slice_kind[gl*BANKS+gb] == 2'd1);
      end
    end
  endgenerate
  `undef SPM_MACRO
  `undef SPM_SLICE

  function integer armed_count(input integer unused);
    integer index;
    begin
      armed_count = 0;
      for (index = 0; index < LANES * BANKS; index = index + 1)
      armed_count = armed_count + slice_armed[index];
    end
  endfunction

  // Called at a negedge. A bank touched in the last cycle is skipped, because its access could
  // meet the upset before the model records it.
  task try_inject(input integer kind, input reg ahead);
    integer lane, bank, page, row, first, second, tries;
    reg done, free;
    begin
      done = 1'b0;
      for (tries = 0; tries < 8 && !done; tries = tries + 1) begin
        lane = $urandom % LANES;
        bank = $urandom % BANKS;
        page = (($urandom % 100) < window_pct) ? (window_base + $urandom % 8) % PAGES : $urandom % PAGES;
        if (ahead) begin
          row  = (patrol_row(0) + 4 + $urandom % AHEAD_ROWS) % (BANKS * PAGES);
          bank = row % BANKS;
          page = row / BANKS;
        end
        // at most half the slices hold an upset, which leaves room for the scrubber races
        free = !bank_used[bank] && !slice_armed[lane*BANKS+bank] &&
            (armed_count(0) < LANES * BANKS / 2);
        if (free && !model[word_index(bank, page, lane)][32]) begin
          first = $urandom % CODE_W;
          second = (first + 1 + $urandom % (CODE_W - 1)) % CODE_W;
          inject_lane = lane;
          inject_bank = bank;
          inject_page = page;
          inject_mask = {{(CODE_W - 1) {1'b0}}, 1'b1} << first;
          if (kind == 2) inject_mask = inject_mask | ({{(CODE_W - 1) {1'b0}}, 1'b1} << second);
          slice_kind[lane*BANKS+bank] = kind;
          injected_slices[lane*BANKS+bank] = 1'b1;
          inject_toggle = ~inject_toggle;
          if (kind == 2) begin
            model[word_index(bank, page, lane)][32] = 1'b1;
            doubles_injected = doubles_injected + 1;
          end else begin
            singles_injected = singles_injected + 1;
          end
          done = 1'b1;
        end
      end
    end
  endtask

  // REQUEST GENERATION
  // Requests are built in shadow copies and driven in one assignment per cycle, because every
  // part-select write to a wide port vector is a separate event for the simulator.
  reg [             PORTS-1:0] next_valid;
  reg [      PORTS*BANK_W-1:0] next_bank;
  reg [      PORTS*PAGE_W-1:0] next_page;
  reg [       PORTS*LANES-1:0] next_wen;
  reg [PORTS*LANES*LANE_W-1:0] next_wdata;
  reg [      LANES*PAGE_W-1:0] next_lane_page;

  task take_requests;
    begin
      next_valid = req_valid;
      next_bank = req_bank;
      next_page = req_page;
      next_wen = req_wen;
      next_wdata = req_wdata;
      next_lane_page = lane_page;
    end
  endtask

  task drive_requests;
    begin
      req_valid = next_valid;
      req_bank  = next_bank;
      req_page  = next_page;
      req_wen   = next_wen;
      req_wdata = next_wdata;
      lane_page = next_lane_page;
    end
  endtask

  task new_request(input integer port);
    integer lane;
    reg [31:0] data;
    reg [LANES*LANE_W-1:0] row;
    reg [LANES-1:0] wen;
    begin
      next_valid[port] = 1'b1;
      next_bank[port*BANK_W+:BANK_W] = (($urandom % 100) < hot_bank_pct) ? hot_bank : $urandom % BANKS;
      next_page[port*PAGE_W+:PAGE_W] = (($urandom % 100) < window_pct) ?
          (window_base + $urandom % 8) % PAGES : $urandom % PAGES;
      if (WRITE_PORTS[port]) begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          data = $urandom;
          wen[lane] = ($urandom % 8) != 0;
          row[lane*LANE_W+:LANE_W] = {1'b0, residue_of(data), data};
          if (($urandom % 100) < poison_pct) begin
            row[lane*LANE_W+LANE_W-1] = 1'b1;
            row[lane*LANE_W+32+:7] = $urandom;
          end
        end
        if (($urandom % 100) < bad_residue_pct) begin
          lane = $urandom % LANES;
          row[lane*LANE_W+32+:7] = row[lane*LANE_W+32+:7] ^ (7'd1 << ($urandom % 7));
        end
        next_wen[port*LANES+:LANES] = wen;
        next_wdata[port*LANES*LANE_W+:LANES*LANE_W] = row;
        if (port == PERM) begin
          // Lane pages within the bank, some shared and some apart, and a page field to ignore.
          for (lane = 0; lane < LANES; lane = lane + 1) begin
            next_lane_page[lane*PAGE_W+:PAGE_W] = (($urandom % 100) < window_pct) ?
                (window_base + $urandom % 8) % PAGES : $urandom % PAGES;
          end
          next_page[port*PAGE_W+:PAGE_W] = $urandom;
        end
      end else if (($urandom % 16) == 0) begin
        // write fields of a read port are ignored
        next_wen[port*LANES+:LANES] = $urandom;
        next_wdata[port*LANES*LANE_W+:LANES*LANE_W] = {LANES{{$urandom, $urandom}}};
      end
    end
  endtask

  always @(negedge clk) begin
    if (random_on) begin : drive
      integer port;
      take_requests();
      for (port = 0; port < PORTS; port = port + 1) begin
        if (!req_valid[port] || accepted[port]) begin
          if (($urandom % 100) < load) new_request(port);
          else next_valid[port] = 1'b0;
        end
      end
      drive_requests();
      if (($urandom % 64) == 0) hot_bank = $urandom % BANKS;
      if (($urandom % 128) == 0) window_base = $urandom % PAGES;
      if (rst_n && init_done && ($urandom % 1000) < inject_pct * 10)
        try_inject(1 + $urandom % 2, 1'b0);
    end
  end

  // RESPONSE AND ACCEPT MONITOR
  task clear_expectations;
    integer index;
    begin
      for (index = 0; index < PORTS * SLOTS; index = index + 1) begin
        exp_rd_valid[index] = 1'b0;
        exp_wr_valid[index] = 1'b0;
      end
      for (index = 0; index < SLOTS; index = index + 1) exp_scrub_valid[index] = 1'b0;
      for (index = 0; index < WORDS; index = index + 1) model[index] = {MODEL_W{1'b0}};
      for (index = 0; index < LANES * BANKS; index = index + 1) slice_kind[index] = 2'd0;
      single_hit_history = 4'd0;
    end
  endtask

  task fail(input [8*64-1:0] what, input integer port, input integer lane);
    begin
      errors = errors + 1;
      if (errors <= 20) $display("FAIL cycle %0d: %0s port %0d lane %0d", cycle, what, port, lane);
    end
  endtask

  always @(posedge clk) begin : monitor
    integer port, lane, slot, due, bank, page, index, accepts;
    reg [MODEL_W-1:0] expected;
    reg [LANE_W-1:0] word;
    reg [LANES*MODEL_W-1:0] row;
    reg error_flag;
    reg [BANKS-1:0] banks_now;

    cycle = cycle + 1;
    slot = cycle % SLOTS;
    accepted = req_valid & req_ready;
    scrub_read_now = 1'b0;
    for (port = 0; port < PORTS; port = port + 1) if (accepted[port]) accept_cycle[port] = cycle;

    if (!rst_n) begin
      // Nothing is accepted or reported while in reset.
      if (req_ready != 0) fail("ready in reset", 0, 0);
      if (rsp_valid != 0 || wr_err != 0 || evt_corrected || scrub_err_valid || init_done)
        fail("output pulse in reset", 0, 0);
      clear_expectations();
      accepted = {PORTS{1'b0}};
      bank_used = {BANKS{1'b0}};
      reset_cycle = cycle + 1;
      init_seen = 1'b0;
      for (port = 0; port < PORTS; port = port + 1) wait_cycles[port] = 0;
      scrub_wait = 0;
    end else begin
      // INIT
      if (!init_done) begin
        if (req_ready != 0) fail("ready before init done", 0, 0);
        if (init_seen) fail("init done fell", 0, 0);
      end else if (!init_seen) begin
        init_seen = 1'b1;
        if (cycle - reset_cycle != INIT_CYCLES) begin
          $display("FAIL cycle %0d: init took %0d cycles", cycle, cycle - reset_cycle);
          errors = errors + 1;
        end
      end

      // READ DATA
      for (port = 0; port < PORTS; port = port + 1) begin
        index = port * SLOTS + slot;
        if (rsp_valid[port] !== exp_rd_valid[index]) fail("read valid at the wrong cycle", port, 0);
        if (exp_rd_valid[index] && rsp_valid[port]) begin
          reads_checked = reads_checked + 1;
          for (lane = 0; lane < LANES; lane = lane + 1) begin
            expected = exp_rd_data[index][lane*MODEL_W+:MODEL_W];
            word = rsp_rdata[(port*LANES+lane)*LANE_W+:LANE_W];
            if (expected[32]) begin
              poison_reads = poison_reads + 1;
              if (word[LANE_W-1] !== 1'b1) begin
                fail("poison missing", port, lane);
                $display("  bank %0d page %0d", exp_rd_row[index] / PAGES,
                         exp_rd_row[index] % PAGES);
              end
              if (word[38:32] !== (residue_of(word[31:0]) ^ 7'd1)) begin
                fail("poisoned word without its residue one off", port, lane);
              end
            end else begin
              if (word[LANE_W-1] !== 1'b0) fail("poison on a good word", port, lane);
              if (word[31:0] !== expected[31:0]) begin
                fail("read data", port, lane);
                $display("  bank %0d page %0d read %h expected %h", exp_rd_row[index] / PAGES,
                         exp_rd_row[index] % PAGES, word[31:0], expected[31:0]);
              end
              if (word[38:32] !== residue_of(word[31:0])) fail("read residue", port, lane);
            end
          end
        end
        exp_rd_valid[index] = 1'b0;

        if (wr_err[port] !== (exp_wr_valid[index] && exp_wr_err[index]))
          fail("write check result", port, 0);
        if (wr_err[port]) wr_err_seen = wr_err_seen + 1;
        exp_wr_valid[index] = 1'b0;
      end

      // CORRECTED EVENTS
      if (evt_corrected !== single_hit_history[1]) fail("corrected event", 0, 0);
      if (evt_corrected) corrected_events = corrected_events + 1;
      single_hit_history = {single_hit_history[2:0], |slice_single_hit};

      // SCRUBBER REPORTS
      if (scrub_err_valid !== exp_scrub_valid[slot] || (scrub_err_valid && scrub_err_page !== exp_scrub_page[slot])) begin
        fail("scrubber report", 0, 0);
        $display("  reported %b page %0d, expected %b page %0d", scrub_err_valid, scrub_err_page,
                 exp_scrub_valid[slot], exp_scrub_page[slot]);
      end
      if (scrub_err_valid) scrub_errors_seen = scrub_errors_seen + 1;
      exp_scrub_valid[slot] = 1'b0;

      banks_now = {BANKS{1'b0}};
      accepts = 0;
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        if (dut.scrub_grant[bank]) begin
          if (banks_now[bank]) fail("two grants on one bank", PORTS, bank);
          banks_now[bank] = 1'b1;
        end
      end
      if (dut.scrub_grant != 0 && !dut.scrub_init && !dut.scrub_write) begin
        // scrub read: expect a report if the row holds an uncorrectable word
        scrub_reads = scrub_reads + 1;
        bank = dut.scrub_bank;
        page = dut.scrub_addr;
        scrub_read_now = 1'b1;
        scrub_read_bank = bank;
        scrub_read_page = page;
        error_flag = 1'b0;
        for (lane = 0; lane < LANES; lane = lane + 1)
        error_flag = error_flag | model[word_index(bank, page, lane)][32];
        due = (cycle + RD_LATENCY + 1) % SLOTS;
        exp_scrub_valid[due] = error_flag;
        exp_scrub_page[due] = page;
      end
      if (dut.scrub_grant != 0 && !dut.scrub_init && dut.scrub_write) begin
        scrub_writes = scrub_writes + 1;
        scrub_write_cycle[dut.scrub_bank] = cycle;
      end

      // ACCEPTED REQUESTS
      for (port = 0; port < PORTS; port = port + 1) begin
        bank = req_bank[port*BANK_W+:BANK_W];
        page = req_page[port*PAGE_W+:PAGE_W] % PAGES;
        if (accepted[port]) begin
          accepts = accepts + 1;
          if (banks_now[bank]) fail("two grants on one bank", port, bank);
          banks_now[bank] = 1'b1;
          if (WRITE_PORTS[port]) begin
            writes_seen = writes_seen + 1;
            error_flag  = 1'b0;
            for (lane = 0; lane < LANES; lane = lane + 1) begin
              if (req_wen[port*LANES+lane]) begin
                word = req_wdata[(port*LANES+lane)*LANE_W+:LANE_W];
                if (port == PERM) page = lane_page[lane*PAGE_W+:PAGE_W] % PAGES;
                model[word_index(bank, page, lane)] = {word[LANE_W-1], word[31:0]};
                if (word[LANE_W-1] == (word[38:32] === residue_of(word[31:0]))) begin
                  error_flag = 1'b1;
                  if (word[LANE_W-1]) poison_upsets_written = poison_upsets_written + 1;
                end
              end
            end
            if (port == PERM && lane_page[PAGE_W+:PAGE_W] != lane_page[0+:PAGE_W])
              perm_split_writes = perm_split_writes + 1;
            due = (cycle + WR_LATENCY) % SLOTS;
            exp_wr_valid[port*SLOTS+due] = 1'b1;
            exp_wr_err[port*SLOTS+due] = error_flag;
          end else begin
            for (lane = 0; lane < LANES; lane = lane + 1)
            row[lane*MODEL_W+:MODEL_W] = model[word_index(bank, page, lane)];
            due = (cycle + RD_LATENCY) % SLOTS;
            exp_rd_valid[port*SLOTS+due] = 1'b1;
            exp_rd_data[port*SLOTS+due] = row;
            exp_rd_row[port*SLOTS+due] = bank * PAGES + page;
          end
        end

        // FAIRNESS
        if (req_valid[port] && !req_ready[port] && init_done) begin
          wait_cycles[port] = wait_cycles[port] + 1;
          if (wait_cycles[port] > max_wait) max_wait = wait_cycles[port];
          if (wait_cycles[port] > FAIR_WAIT) fail("port starved", port, 0);
        end else begin
          wait_cycles[port] = 0;
        end
      end
      bank_used = banks_now;

      if (dut.scrub_request != 0 && (dut.scrub_request & dut.scrub_grant) == 0) begin
        scrub_wait = scrub_wait + 1;
        if (scrub_wait >= SCRUB_WAIT) fail("scrubber starved", PORTS, 0);
      end else begin
        scrub_wait = 0;
      end
    end
  end

  // DIRECTED HELPERS
  // Both run from negedges and read the acceptance that the monitor saw at the posedge before.
  task wait_cycles_n(input integer count);
    integer index;
    begin
      for (index = 0; index < count; index = index + 1) @(negedge clk);
    end
  endtask

  task issue(input integer port, input integer bank, input integer page);
    begin
      req_valid[port] = 1'b1;
      req_bank[port*BANK_W+:BANK_W] = bank;
      req_page[port*PAGE_W+:PAGE_W] = page;
      @(negedge clk);
      while (!accepted[port]) @(negedge clk);
      req_valid[port] = 1'b0;
    end
  endtask

  task fill_row(input integer port, input integer bank, input integer page, input [31:0] base);
    integer lane;
    reg [31:0] data;
    begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        data = base + lane * 32'h01010101;
        req_wen[port*LANES+lane] = 1'b1;
        req_wdata[(port*LANES+lane)*LANE_W+:LANE_W] = {1'b0, residue_of(data), data};
      end
      issue(port, bank, page);
    end
  endtask

  // Stops random traffic. A request already offered stays up until it is taken.
  task quiesce;
    begin
      random_on = 1'b0;
      @(negedge clk);
      req_valid = req_valid & ~accepted;
      while (req_valid != 0) begin
        @(negedge clk);
        req_valid = req_valid & ~accepted;
      end
      wait_cycles_n(RD_LATENCY + 4);
    end
  endtask

  task do_reset(input integer cycles_low, input reg keep_traffic);
    integer port;
    begin
      @(negedge clk);
      rst_n = 1'b0;
      wait_cycles_n(cycles_low);
      // requests waiting in the first cycle after reset
      take_requests();
      for (port = 0; port < PORTS; port = port + 1) new_request(port);
      drive_requests();
      rst_n = 1'b1;
      resets_done = resets_done + 1;
      if (!keep_traffic) begin
        random_on = 1'b0;
        while (!init_done) @(negedge clk);
        quiesce();
      end
    end
  endtask

  // Reads every row, one read port per bank streaming through the pages.
  task sweep;
    integer bank, port, done_banks;
    integer next_page [0:BANKS-1];
    integer sweep_port[0:BANKS-1];
    begin
      sweep_port[0] = `LMF_SPM_P_NTT_RD;
      sweep_port[1] = `LMF_SPM_P_DMA_RD;
      sweep_port[2] = `LMF_SPM_P_SCALE_RD;
      sweep_port[3] = `LMF_SPM_P_PERM_RD;
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        port = sweep_port[bank];
        next_page[bank] = 1;
        req_valid[port] = 1'b1;
        req_bank[port*BANK_W+:BANK_W] = bank;
        req_page[port*PAGE_W+:PAGE_W] = 0;
      end
      done_banks = 0;
      while (done_banks < BANKS) begin
        @(negedge clk);
        for (bank = 0; bank < BANKS; bank = bank + 1) begin
          port = sweep_port[bank];
          if (req_valid[port] && accepted[port]) begin
            if (next_page[bank] == PAGES) begin
              req_valid[port] = 1'b0;
              done_banks = done_banks + 1;
            end else begin
              req_page[port*PAGE_W+:PAGE_W] = next_page[bank];
              next_page[bank] = next_page[bank] + 1;
            end
          end
        end
      end
    end
  endtask

  // Scrubber races a port write to the word it is about to write back. Variant 0 rewrites the
  // word, 1 another lane of the row and 2 the same lane on another page.
  task scrub_race(input integer delay, input integer busy, input integer variant);
    integer lane, bank, page, row, other, count, read_cycle, write_cycle;
    begin
      // a row a little ahead of the patrol, in a slice that holds no older upset
      row  = patrol_row(0) + 8;
      lane = $urandom % LANES;
      for (
          count = 0; count < LANES * BANKS && slice_armed[lane*BANKS+row%BANKS]; count = count + 1
      ) begin
        lane = (lane + 1) % LANES;
        if (lane == 0) row = row + 1;
      end
      bank = row % BANKS;
      page = (row / BANKS) % PAGES;
      if (slice_armed[lane*BANKS+bank]) fail("no free slice for a race", PORTS, 0);
      fill_row(`LMF_SPM_P_DMA_WR, bank, page, $urandom);
      wait_cycles_n(2);
      inject_lane = lane;
      inject_bank = bank;
      inject_page = page;
      inject_mask = {{(CODE_W - 1) {1'b0}}, 1'b1} << ($urandom % CODE_W);
      slice_kind[lane*BANKS+bank] = 2'd1;
      inject_toggle = ~inject_toggle;
      singles_injected = singles_injected + 1;

      // wait for the patrol read of the row
      count = 0;
      @(negedge clk);
      while (!(scrub_read_now && scrub_read_bank == bank && scrub_read_page == page)
             && count < 8 * BANKS * PAGES) begin
        @(negedge clk);
        count = count + 1;
      end
      if (count >= 8 * BANKS * PAGES) fail("patrol never read the row", PORTS, lane);
      read_cycle = cycle;
      scrub_write_cycle[bank] = 0;
      wait_cycles_n(delay - 1);

      other = `LMF_SPM_P_MAU_RD0;
      if (busy > 0) begin
        req_valid[other] = 1'b1;
        req_bank[other*BANK_W+:BANK_W] = bank;
        req_page[other*PAGE_W+:PAGE_W] = page;
      end
      req_wen[`LMF_SPM_P_MAU_WR*LANES+:LANES] = {LANES{1'b0}};
      req_wen[`LMF_SPM_P_MAU_WR*LANES+((variant==1)?(lane+1)%LANES : lane)] = 1'b1;
      req_wdata[(`LMF_SPM_P_MAU_WR*LANES+lane)*LANE_W+:LANE_W] = {1'b0, 7'd0, 32'd0};
      req_wdata[(`LMF_SPM_P_MAU_WR*LANES+(lane+1)%LANES)*LANE_W+:LANE_W] = {1'b0, 7'd0, 32'd0};
      issue(`LMF_SPM_P_MAU_WR, bank, (variant == 2) ? (page + 1) % PAGES : page);
      write_cycle = accept_cycle[`LMF_SPM_P_MAU_WR];
      wait_cycles_n(busy);
      while (req_valid[other] && !accepted[other]) @(negedge clk);
      req_valid[other] = 1'b0;
      wait_cycles_n(12);

      // the port write landed between the patrol read and its write-back
      if (variant == 0 && write_cycle > read_cycle && scrub_write_cycle[bank] > write_cycle)
        races_cancelled = races_cancelled + 1;
      if (slice_armed[lane*BANKS+bank]) fail("upset left after the race", PORTS, lane);
      issue(`LMF_SPM_P_DMA_RD, bank, page);
      issue(`LMF_SPM_P_DMA_RD, bank, (page + 1) % PAGES);
      wait_cycles_n(RD_LATENCY + 2);
    end
  endtask

  // SEQUENCE
  integer index, port, bank, page, step, lane;
  reg [31:0] perm_word;

  initial begin
    seed = SEED;
    dummy = $urandom(seed);
    req_valid = {PORTS{1'b0}};
    req_bank = {PORTS * BANK_W{1'b0}};
    req_page = {PORTS * PAGE_W{1'b0}};
    req_wen = {PORTS * LANES{1'b0}};
    req_wdata = {PORTS * LANES * LANE_W{1'b0}};
    lane_page = {LANES * PAGE_W{1'b0}};
    accepted = {PORTS{1'b0}};
    bank_used = {BANKS{1'b0}};
    clear_expectations();

    // reset from power-up, requests already waiting
    wait_cycles_n(3);
    do_reset(2, 1'b0);

    // every word reads zero after init
    sweep();
    wait_cycles_n(RD_LATENCY + 2);

    // heavy traffic on all ports, many bank conflicts
    load = 90;
    hot_bank_pct = 40;
    bad_residue_pct = 5;
    poison_pct = 2;
    random_on = 1'b1;
    wait_cycles_n(2 * TRAFFIC);

    // moderate traffic with upsets
    load = 25;
    hot_bank_pct = 10;
    inject_pct = 8;
    wait_cycles_n(2 * TRAFFIC);
    inject_pct = 0;
    quiesce();

    // idle scrubbing: every upset is written back and every double reported
    injected_slices = {LANES * BANKS{1'b0}};
    for (step = 0; step < 12; step = step + 1) begin
      @(negedge clk);
      try_inject(1 + step % 2, 1'b1);
      wait_cycles_n(3);
    end
    wait_cycles_n(8 * AHEAD_ROWS);
    if ((slice_armed & injected_slices) != 0) fail("upsets left behind the patrol", PORTS, 0);

    // read back every word
    sweep();
    wait_cycles_n(RD_LATENCY + 2);

    // per-lane pages on the permutation port
    for (step = 0; step < 16; step = step + 1) begin
      bank = $urandom % BANKS;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        lane_page[lane*PAGE_W+:PAGE_W] = (step * LANES + lane * 5) % PAGES;
        req_wen[PERM*LANES+lane] = 1'b1;
        perm_word = 32'h5a5a0000 + step * 256 + lane;
        req_wdata[(PERM*LANES+lane)*LANE_W+:LANE_W] = {1'b0, residue_of(perm_word), perm_word};
      end
      issue(PERM, bank, $urandom);
      for (lane = 0; lane < LANES; lane = lane + 1)
      issue(`LMF_SPM_P_PERM_RD, bank, (step * LANES + lane * 5) % PAGES);
    end
    wait_cycles_n(RD_LATENCY + 2);

    // poison on a matching residue, one off and far off
    for (step = 0; step < 3; step = step + 1) begin
      bank = step % BANKS;
      page = (7 + step) % PAGES;
      fill_row(`LMF_SPM_P_MAU_WR, bank, page, 32'h3c3c0000 + step);
      lane = (step * 5) % LANES;
      perm_word = 32'h3c3c0000 + step + lane * 32'h01010101;
      req_wdata[(`LMF_SPM_P_MAU_WR*LANES+lane)*LANE_W+32+:8] = {
        1'b1, residue_of(perm_word) ^ ((step == 0) ? 7'd0 : (step == 1) ? 7'd1 : 7'd24)
      };
      issue(`LMF_SPM_P_MAU_WR, bank, page);
      wait_cycles_n(WR_LATENCY + 1);
      issue(`LMF_SPM_P_DMA_RD, bank, page);
      wait_cycles_n(RD_LATENCY + 2);
    end

    // scrubber write-back against racing port writes
    for (step = 1; step <= 6; step = step + 1) scrub_race(step, 0, 0);
    scrub_race(2, 3, 0);
    scrub_race(4, 2, 0);
    scrub_race(2, 0, 1);
    scrub_race(2, 0, 2);

    // reset in mid-traffic, then requests from the first cycle after it
    load = 80;
    hot_bank_pct = 30;
    random_on = 1'b1;
    wait_cycles_n(TRAFFIC);
    do_reset(3, 1'b1);
    wait_cycles_n(TRAFFIC);
    // reset again while init is still running
    do_reset(1, 1'b1);
    wait_cycles_n(PAGES / 2);
    do_reset(2, 1'b1);
    wait_cycles_n(TRAFFIC);
    quiesce();

    // COVERAGE
    if (wr_err_seen == 0) fail("no write check failure seen", 0, 0);
    if (poison_reads == 0) fail("no poisoned read seen", 0, 0);
    if (poison_upsets_written == 0) fail("no poison bit on a matching residue written", 0, 0);
    if (corrected_events == 0) fail("no corrected event seen", 0, 0);
    if (scrub_errors_seen == 0) fail("no scrubber report seen", 0, 0);
    if (races_cancelled < 5) fail("too few scrubber races", 0, 0);
    if (perm_split_writes == 0) fail("no split permutation write", 0, 0);
    if (max_wait < 4) fail("too little contention", 0, 0);
    if (scrub_writes == 0) fail("no scrubber write-back", 0, 0);

    $display("reads %0d, writes %0d, write check failures %0d, poisoned lanes read %0d",
             reads_checked, writes_seen, wr_err_seen, poison_reads);
    $display("poison bits on matching residues written %0d", poison_upsets_written);
    $display("upsets %0d single %0d double, corrected events %0d, scrubber reports %0d",
             singles_injected, doubles_injected, corrected_events, scrub_errors_seen);
    $display("scrub reads %0d, write-backs %0d, races %0d, longest port wait %0d, resets %0d",
             scrub_reads, scrub_writes, races_cancelled, max_wait, resets_done);
    if (errors == 0) $display("PASS tb_spm");
    else $display("FAIL tb_spm: %0d errors", errors);
    $finish;
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_spm: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

endmodule
