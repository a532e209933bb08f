// Context manager against models of the ring port, expander, scoreboard, memory manager and reliability unit.
module tb_ctx;

  localparam WATCHDOG_CYCLES = 400000;
  localparam CTXS = 16;
  localparam MEM_BEATS = 16384;  // 1 MB of host memory
  localparam RING_LOG = 5;
  localparam RING_SIZE = 32;
  localparam CPL_LOG = 4;
  localparam CPL_SIZE = 16;
  localparam POOL_PAGES = 100;
  localparam SLOTS = 4;  // ring bursts in flight in the DMA model
  localparam EXP_DEPTH = 256;
  localparam REC_DEPTH = 64;

  // DESCRIPTOR AND FAULT CODES
  localparam [7:0] D_JOB_BEGIN = 8'h01;
  localparam [7:0] D_JOB_END = 8'h02;
  localparam [7:0] D_UOP = 8'h07;
  localparam [7:0] D_CMULT = 8'h10;
  localparam [7:0] F_NONE = 8'h00;
  localparam [7:0] F_PARAM = 8'h08;
  localparam [7:0] F_QUOTA = 8'h09;
  localparam [7:0] F_ADDR = 8'h0A;
  localparam [7:0] F_ABORT = 8'h0B;
  localparam [7:0] F_WATCHDOG = 8'h05;
  localparam [7:0] F_RING_BUS = 8'h0E;
  localparam [1:0] ST_OK = 2'd0;
  localparam [1:0] ST_QUOTA = 2'd1;
  localparam [1:0] ST_FAULT = 2'd2;
  localparam [1:0] KIND_DESC = 2'd0;
  localparam [1:0] KIND_PARAM = 2'd1;
  localparam [1:0] KIND_RECORD = 2'd2;
  localparam CYC_ZERO = 0;
  localparam CYC_JEND = 1;
  localparam CYC_KILL = 2;
  localparam CYC_ANY = 3;

  // register offsets
  localparam [7:0] R_RING_BASE_LO = 8'h00;
  localparam [7:0] R_RING_BASE_HI = 8'h04;
  localparam [7:0] R_RING_SIZE = 8'h08;
  localparam [7:0] R_RING_TAIL = 8'h0C;
  localparam [7:0] R_RING_HEAD = 8'h10;
  localparam [7:0] R_CPL_BASE_LO = 8'h14;
  localparam [7:0] R_CPL_SIZE = 8'h1C;
  localparam [7:0] R_CPL_INDEX = 8'h20;
  localparam [7:0] R_CPL_HEAD = 8'h24;
  localparam [7:0] R_QUOTA = 8'h28;
  localparam [7:0] R_RD_BASE_LO = 8'h30;
  localparam [7:0] R_RD_LIMIT_LO = 8'h38;
  localparam [7:0] R_WR_BASE_LO = 8'h40;
  localparam [7:0] R_WR_LIMIT_LO = 8'h48;
  localparam [7:0] R_ABORT = 8'h50;
  localparam [7:0] R_FAULT_CLEAR = 8'h54;
  localparam [7:0] R_STATUS = 8'h58;
  localparam [7:0] R_JOB_NUMBER = 8'h5C;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  integer cycle = 0;
  integer errors = 0;
  integer seed;

  // DUT PORTS
  reg          reg_wr_valid = 1'b0;
  reg          reg_rd_valid = 1'b0;
  reg  [ 15:0] reg_addr = 16'd0;
  reg  [ 31:0] reg_wdata = 32'd0;
  wire [ 31:0] reg_rdata;
  wire         ring_req_valid;
  reg          ring_req_ready = 1'b0;
  wire         ring_req_write;
  wire [  3:0] ring_req_ctx;
  wire [  1:0] ring_req_kind;
  wire [ 47:0] ring_req_addr;
  wire [  4:0] ring_req_beats;
  wire [511:0] ring_req_wdata;
  reg          ring_rsp_valid = 1'b0;
  reg  [  3:0] ring_rsp_ctx = 4'd0;
  reg  [  1:0] ring_rsp_kind = 2'd0;
  reg  [511:0] ring_rsp_data = 512'd0;
  reg          ring_rsp_last = 1'b0;
  reg          ring_rsp_err = 1'b0;
  wire         desc_valid;
  reg          desc_ready = 1'b0;
  wire [  3:0] desc_ctx;
  wire [511:0] desc_data;
  reg  [ 15:0] cmd_ctx_idle = 16'hFFFF;
  wire         prm_wr_valid;
  wire [  3:0] prm_wr_ctx;
  wire [  4:0] prm_wr_beat;
  wire [511:0] prm_wr_data;
  wire         adm_req_valid;
  reg          adm_req_ready = 1'b0;
  wire [  3:0] adm_req_ctx;
  wire [ 11:0] adm_req_pages;
  reg          jend_valid = 1'b0;
  reg  [  3:0] jend_ctx = 4'd0;
  wire         jrel_valid;
  reg          jrel_ready = 1'b0;
  wire [  3:0] jrel_ctx;
  reg          jrel_done = 1'b0;
  wire [ 15:0] job_active;
  wire [511:0] wdog_budget;
  wire [3071:0] ctx_window;
  reg  [ 15:0] sb_ctx_empty = 16'hFFFF;
  reg          spm_init_done = 1'b0;
  reg          kill_valid = 1'b0;
  reg  [  3:0] kill_ctx = 4'd0;
  reg  [  7:0] kill_code = 8'd0;
  wire         kill_ack;
  reg          kill_done = 1'b0;
  reg  [ 15:0] fault_wait = 16'd0;
  wire [ 15:0] unit_bursts;
  wire         flt_valid;
  wire [  3:0] flt_ctx;
  wire [  7:0] flt_code;
  wire [ 31:0] flt_info;
  reg  [ 15:0] ctx_halt = 16'd0;
  wire         ring_idle;
  wire         rec_evt_valid;
  wire [  3:0] rec_evt_ctx;
  wire         rec_evt_fault;

  lmf_ctx_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_wr_valid  (reg_wr_valid),
      .reg_rd_valid  (reg_rd_valid),
      .reg_addr      (reg_addr),
      .reg_wdata     (reg_wdata),
      .reg_rdata     (reg_rdata),
      .ring_req_valid(ring_req_valid),
      .ring_req_ready(ring_req_ready),
      .ring_req_write(ring_req_write),
      .ring_req_ctx  (ring_req_ctx),
      .ring_req_kind (ring_req_kind),
      .ring_req_addr (ring_req_addr),
      .ring_req_beats(ring_req_beats),
      .ring_req_wdata(ring_req_wdata),
      .ring_rsp_valid(ring_rsp_valid),
      .ring_rsp_ctx  (ring_rsp_ctx),
      .ring_rsp_kind (ring_rsp_kind),
      .ring_rsp_data (ring_rsp_data),
      .ring_rsp_last (ring_rsp_last),
      .ring_rsp_err  (ring_rsp_err),
      .desc_valid    (desc_valid),
      .desc_ready    (desc_ready),
      .desc_ctx      (desc_ctx),
      .desc_data     (desc_data),
      .cmd_ctx_idle  (cmd_ctx_idle),
      .prm_wr_valid  (prm_wr_valid),
      .prm_wr_ctx    (prm_wr_ctx),
      .prm_wr_beat   (prm_wr_beat),
      .prm_wr_data   (prm_wr_data),
      .adm_req_valid (adm_req_valid),
      .adm_req_ready (adm_req_ready),
      .adm_req_ctx   (adm_req_ctx),
      .adm_req_pages (adm_req_pages),
      .jend_valid    (jend_valid),
      .jend_ctx      (jend_ctx),
      .jrel_valid    (jrel_valid),
      .jrel_ready    (jrel_ready),
      .jrel_ctx      (jrel_ctx),
      .jrel_done     (jrel_done),
      .job_active    (job_active),
      .wdog_budget   (wdog_budget),
      .ctx_window    (ctx_window),
      .sb_ctx_empty  (sb_ctx_empty),
      .spm_init_done (spm_init_done),
      .kill_valid    (kill_valid),
      .kill_ctx      (kill_ctx),
      .kill_code     (kill_code),
      .kill_ack      (kill_ack),
      .kill_done     (kill_done),
      .fault_wait    (fault_wait),
      .unit_bursts   (unit_bursts),
      .flt_valid     (flt_valid),
      .flt_ctx       (flt_ctx),
      .flt_code      (flt_code),
      .flt_info      (flt_info),
      .ctx_halt      (ctx_halt),
      .ring_idle     (ring_idle),
      .rec_evt_valid (rec_evt_valid),
      .rec_evt_ctx   (rec_evt_ctx),
      .rec_evt_fault (rec_evt_fault)
  );

  // CLOCK AND WATCHDOG
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  task automatic fail2(input [8*48-1:0] what, input integer ctx, input [63:0] got,
                       input [63:0] expected);
    begin
      errors = errors + 1;
      $display("FAIL %0s ctx %0d: got %h expected %h at cycle %0d", what, ctx, got, expected, cycle);
    end
  endtask

  // HOST MEMORY AND ADDRESS PLAN
  reg [511:0] mem[0:MEM_BEATS-1];

  function automatic [47:0] ring_base(input integer c);
    ring_base = 48'h10000 + c * 48'h1000;
  endfunction
  function automatic [47:0] cpl_base(input integer c);
    cpl_base = 48'h20000 + c * 48'h1000;
  endfunction
  function automatic [47:0] param_base(input integer c, input integer slot);
    param_base = 48'h40000 + c * 48'h4000 + (slot % 8) * 48'h800;
  endfunction

  // REGISTER BUS
  reg bus_busy = 1'b0;

  task automatic reg_write(input [15:0] addr, input [31:0] data);
    begin
      while (bus_busy) @(negedge clk);
      bus_busy = 1'b1;
      @(negedge clk);
      reg_wr_valid = 1'b1;
      reg_addr = addr;
      reg_wdata = data;
      @(negedge clk);
      reg_wr_valid = 1'b0;
      bus_busy = 1'b0;
    end
  endtask

  task automatic reg_read(input [15:0] addr, output [31:0] data);
    begin
      while (bus_busy) @(negedge clk);
      bus_busy = 1'b1;
      @(negedge clk);
      reg_rd_valid = 1'b1;
      reg_addr = addr;
      @(negedge clk);
      reg_rd_valid = 1'b0;
      data = reg_rdata;
      bus_busy = 1'b0;
    end
  endtask

  function automatic [15:0] creg(input integer c, input [7:0] offset);
    creg = 16'h1000 + c * 16'h100 + offset;
  endfunction

  task automatic ctx_write(input integer c, input [7:0] offset, input [31:0] data);
    reg_write(creg(c, offset), data);
  endtask

  task automatic ctx_read(input integer c, input [7:0] offset, output [31:0] data);
    reg_read(creg(c, offset), data);
  endtask

  task automatic expect_state(input integer c, input [2:0] state);
    reg [31:0] value;
    begin
      ctx_read(c, R_STATUS, value);
      if (value[2:0] !== state) fail2("context state", c, value[2:0], state);
    end
  endtask

  // EXPECTED DESCRIPTOR STREAMS
  reg [511:0] exp_desc[0:CTXS*EXP_DEPTH-1];
  integer exp_wr[0:CTXS-1];
  integer exp_rd[0:CTXS-1];
  integer loose[0:CTXS-1];  // stream may stop early at a fault

  task automatic expect_desc(input integer c, input [511:0] d);
    begin
      exp_desc[c*EXP_DEPTH+(exp_wr[c]%EXP_DEPTH)] = d;
      exp_wr[c] = exp_wr[c] + 1;
    end
  endtask

  // EXPECTED RECORDS
  reg [1:0] er_status[0:CTXS*REC_DEPTH-1];
  reg [7:0] er_code[0:CTXS*REC_DEPTH-1];
  reg [31:0] er_job[0:CTXS*REC_DEPTH-1];
  reg [31:0] er_count[0:CTXS*REC_DEPTH-1];
  reg [15:0] er_index[0:CTXS*REC_DEPTH-1];
  reg [11:0] er_peak[0:CTXS*REC_DEPTH-1];
  integer er_cycles[0:CTXS*REC_DEPTH-1];
  integer er_exact[0:CTXS*REC_DEPTH-1];
  integer er_wr[0:CTXS-1];
  integer er_rd[0:CTXS-1];
  integer cpl_idx[0:CTXS-1];
  integer cpl_phase[0:CTXS-1];
  integer records[0:CTXS-1];
  integer events[0:CTXS-1];
  integer fault_events[0:CTXS-1];
  reg [1:0] last_status[0:CTXS-1];
  reg [7:0] last_code[0:CTXS-1];

  task automatic expect_record(input integer c, input [1:0] status, input [7:0] code,
                               input [31:0] job, input [31:0] count, input [15:0] index,
                               input [11:0] peak, input integer cycles_mode, input integer exact);
    integer k;
    begin
      k = c * REC_DEPTH + (er_wr[c] % REC_DEPTH);
      er_status[k] = status;
      er_code[k] = code;
      er_job[k] = job;
      er_count[k] = count;
      er_index[k] = index;
      er_peak[k] = peak;
      er_cycles[k] = cycles_mode;
      er_exact[k] = exact;
      er_wr[c] = er_wr[c] + 1;
    end
  endtask

  // JOB TIMES SEEN BY THE MODELS
  integer grant_cycle[0:CTXS-1];
  integer jend_cycle[0:CTXS-1];
  integer kill_cycle[0:CTXS-1];
  integer grants = 0;
  reg [3:0] grant_order[0:255];
  reg [11:0] grant_pages[0:255];

  // PER-CONTEXT HOST STATE
  integer tail[0:CTXS-1];
  integer jobs[0:CTXS-1];

  // DMA MODEL
  // Up to four ring bursts in flight, each answered after a random latency, with beats of different
  // bursts interleaved and optional error responses.
  reg slot_valid[0:SLOTS-1];
  reg [3:0] slot_ctx[0:SLOTS-1];
  reg [1:0] slot_kind[0:SLOTS-1];
  reg [47:0] slot_addr[0:SLOTS-1];
  integer slot_beats[0:SLOTS-1];
  integer slot_sent[0:SLOTS-1];
  integer slot_time[0:SLOTS-1];
  integer slot_err_beat[0:SLOTS-1];
  integer max_latency = 60;
  integer ready_pct = 70;
  reg ring_hold = 1'b0;  // the ring port takes no request
  integer desc_err_pct[0:CTXS-1];
  integer force_prm_err[0:CTXS-1];
  integer force_rec_err[0:CTXS-1];
  integer outstanding[0:CTXS-1];
  integer desc_fetches[0:CTXS-1];
  integer prm_fetches[0:CTXS-1];

  function automatic integer free_slot(input integer dummy);
    integer s;
    begin
      free_slot = -1;
      for (s = SLOTS - 1; s >= 0; s = s - 1) if (!slot_valid[s]) free_slot = s;
    end
  endfunction

  always @(negedge clk) begin
    ring_req_ready = rst_n && !ring_hold && (free_slot(0) >= 0) && (($urandom % 100) < ready_pct);
  end

  task automatic check_record(input integer c, input [47:0] addr, input [511:0] data);
    integer k;
    integer expected_cycles;
    begin
      if (addr !== cpl_base(c) + cpl_idx[c] * 64) fail2("record address", c, addr, cpl_base(c) + cpl_idx[c] * 64);
      if (data[31] !== cpl_phase[c][0]) fail2("record phase", c, data[31], cpl_phase[c]);
      if (data[19:16] !== c[3:0]) fail2("record context", c, data[19:16], c);
      last_status[c] = data[1:0];
      last_code[c] = data[15:8];
      if (loose[c]) begin
        if ((data[1:0] == ST_FAULT) && (data[15:8] !== F_RING_BUS)) fail2("loose record code", c, data[15:8], F_RING_BUS);
      end else if (er_rd[c] == er_wr[c]) begin
        fail2("unexpected record", c, data[63:0], 0);
      end else begin
        k = c * REC_DEPTH + (er_rd[c] % REC_DEPTH);
        er_rd[c] = er_rd[c] + 1;
        if (data[7:0] !== {6'd0, er_status[k]}) fail2("record status", c, data[7:0], er_status[k]);
        if (data[15:8] !== er_code[k]) fail2("record code", c, data[15:8], er_code[k]);
        if (er_exact[k]) begin
          if (data[63:32] !== er_job[k]) fail2("record job", c, data[63:32], er_job[k]);
          if (data[95:64] !== er_count[k]) fail2("record count", c, data[95:64], er_count[k]);
          if (data[127:96] !== {16'd0, er_index[k]}) fail2("record index", c, data[127:96], er_index[k]);
          if (data[191:160] !== {20'd0, er_peak[k]}) fail2("record peak", c, data[191:160], er_peak[k]);
          expected_cycles = (er_cycles[k] == CYC_ZERO) ? 0 : (er_cycles[k] == CYC_JEND) ?
              jend_cycle[c] - grant_cycle[c] : kill_cycle[c] - grant_cycle[c];
          if ((er_cycles[k] != CYC_ANY) && (data[159:128] !== expected_cycles))
            fail2("record cycles", c, data[159:128], expected_cycles);
          if (data[511:192] !== 320'd0) fail2("record padding", c, data[255:192], 0);
        end
      end
    end
  endtask

  integer s_take;
  integer beat_base;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (s_take = 0; s_take < SLOTS; s_take = s_take + 1) slot_valid[s_take] = 1'b0;
    end else if (ring_req_valid && ring_req_ready) begin
      s_take = free_slot(0);
      if (ring_req_addr[5:0] != 6'd0) fail2("ring address alignment", ring_req_ctx, ring_req_addr, 0);
      if ((ring_req_beats == 5'd0) || (ring_req_beats > 5'd16)) fail2("ring beats", ring_req_ctx, ring_req_beats, 16);
      if ({1'b0, ring_req_addr[11:6]} + ring_req_beats > 7'd64) fail2("ring burst crosses 4 KB", ring_req_ctx, ring_req_addr, ring_req_beats);
      if (ring_req_write != (ring_req_kind == KIND_RECORD)) fail2("ring write kind", ring_req_ctx, ring_req_kind, 2);
      if (ring_req_kind == KIND_DESC) begin
        desc_fetches[ring_req_ctx] = desc_fetches[ring_req_ctx] + 1;
        if ((ring_req_addr < ring_base(ring_req_ctx)) ||
            (ring_req_addr + ring_req_beats * 64 > ring_base(ring_req_ctx) + RING_SIZE * 64))
          fail2("descriptor fetch outside the ring", ring_req_ctx, ring_req_addr, ring_base(ring_req_ctx));
        if (ctx_halt[ring_req_ctx]) fail2("fetch while halted", ring_req_ctx, 1, 0);
      end
      if (ring_req_kind == KIND_PARAM) prm_fetches[ring_req_ctx] = prm_fetches[ring_req_ctx] + 1;
      slot_valid[s_take] = 1'b1;
      slot_ctx[s_take] = ring_req_ctx;
      slot_kind[s_take] = ring_req_kind;
      slot_addr[s_take] = ring_req_addr;
      slot_beats[s_take] = ring_req_write ? 1 : ring_req_beats;
      slot_sent[s_take] = 0;
      slot_time[s_take] = cycle + 2 + ($urandom % max_latency);
      slot_err_beat[s_take] = -1;
      if (ring_req_write && (ring_req_wdata[1:0] == ST_FAULT) && (outstanding[ring_req_ctx] != 0))
        fail2("fault record before the context's bursts drained", ring_req_ctx,
              outstanding[ring_req_ctx], 0);
      outstanding[ring_req_ctx] = outstanding[ring_req_ctx] + 1;
      if ((ring_req_kind == KIND_DESC) && (($urandom % 100) < desc_err_pct[ring_req_ctx]))
        slot_err_beat[s_take] = $urandom % ring_req_beats;
      if ((ring_req_kind == KIND_PARAM) && force_prm_err[ring_req_ctx]) begin
        slot_err_beat[s_take] = 0;
        force_prm_err[ring_req_ctx] = 0;
      end
      if (ring_req_write) begin
        if (force_rec_err[ring_req_ctx]) begin
          slot_err_beat[s_take] = 0;
          force_rec_err[ring_req_ctx] = 0;
        end else begin
          mem[ring_req_addr[19:6]] = ring_req_wdata;
          check_record(ring_req_ctx, ring_req_addr, ring_req_wdata);
          cpl_idx[ring_req_ctx] = (cpl_idx[ring_req_ctx] + 1) % CPL_SIZE;
          if (cpl_idx[ring_req_ctx] == 0) cpl_phase[ring_req_ctx] = 1 - cpl_phase[ring_req_ctx];
          records[ring_req_ctx] = records[ring_req_ctx] + 1;
        end
      end
    end
  end

  // response beats, one per cycle from a random ready burst
  integer s_pick;
  integer s_try;
  integer s_first;

  always @(negedge clk) begin
    ring_rsp_valid = 1'b0;
    ring_rsp_err = 1'b0;
    ring_rsp_last = 1'b0;
    if (rst_n) begin
      s_pick = -1;
      s_first = $urandom % SLOTS;
      for (s_try = 0; s_try < SLOTS; s_try = s_try + 1) begin
        if ((s_pick < 0) && slot_valid[(s_first+s_try)%SLOTS] && (slot_time[(s_first+s_try)%SLOTS] <= cycle))
          s_pick = (s_first + s_try) % SLOTS;
      end
      if ((s_pick >= 0) && (($urandom % 4) != 0)) begin
        ring_rsp_valid = 1'b1;
        ring_rsp_ctx = slot_ctx[s_pick];
        ring_rsp_kind = slot_kind[s_pick];
        ring_rsp_last = (slot_sent[s_pick] == slot_beats[s_pick] - 1);
        ring_rsp_err = (slot_sent[s_pick] == slot_err_beat[s_pick]);
        beat_base = slot_addr[s_pick][19:6];
        ring_rsp_data = ring_rsp_err ? {16{32'hDEAD_BEEF}} :
            (slot_kind[s_pick] == KIND_RECORD) ? 512'd0 : mem[beat_base+slot_sent[s_pick]];
        slot_sent[s_pick] = slot_sent[s_pick] + 1;
        if (ring_rsp_last) begin
          slot_valid[s_pick] = 1'b0;
          outstanding[slot_ctx[s_pick]] = outstanding[slot_ctx[s_pick]] - 1;
        end
      end
    end
  end

  // EXPANDER AND SCOREBOARD MODEL
  integer busy_until[0:CTXS-1];
  integer jend_due[0:CTXS-1];  // cycle of the JOB_END retirement, or -1
  integer hold_jend[0:CTXS-1];
  integer end_sent[0:CTXS-1];
  integer killing[0:CTXS-1];
  integer desc_seen[0:CTXS-1];
  integer c_model;
  integer k_model;

  always @(negedge clk) begin
    desc_ready = ($urandom % 100) < 60;
    for (c_model = 0; c_model < CTXS; c_model = c_model + 1) begin
      cmd_ctx_idle[c_model] = (busy_until[c_model] <= cycle);
      sb_ctx_empty[c_model] = (jend_due[c_model] < 0) && (busy_until[c_model] <= cycle);
    end
    jend_valid = 1'b0;
    for (c_model = 0; c_model < CTXS; c_model = c_model + 1) begin
      if (!jend_valid && (jend_due[c_model] >= 0) && (jend_due[c_model] <= cycle) && !hold_jend[c_model]) begin
        jend_valid = 1'b1;
        jend_ctx = c_model;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && jend_valid) begin
      jend_due[jend_ctx] = -1;
      jend_cycle[jend_ctx] = cycle;
    end
    if (rst_n && desc_valid && desc_ready) begin
      if (!cmd_ctx_idle[desc_ctx] && !killing[desc_ctx]) fail2("descriptor to a busy sequencer", desc_ctx, 1, 0);
      if (desc_data[7:0] == D_JOB_BEGIN) fail2("JOB_BEGIN passed to the expander", desc_ctx, 1, 0);
      busy_until[desc_ctx] = cycle + 1 + ($urandom % 6);
      desc_seen[desc_ctx] = desc_seen[desc_ctx] + 1;
      if (!killing[desc_ctx]) begin
        if (exp_rd[desc_ctx] == exp_wr[desc_ctx]) begin
          fail2("unexpected descriptor", desc_ctx, desc_data[63:0], 0);
        end else begin
          k_model = desc_ctx * EXP_DEPTH + (exp_rd[desc_ctx] % EXP_DEPTH);
          if (desc_data !== exp_desc[k_model]) fail2("descriptor", desc_ctx, desc_data[63:0], exp_desc[k_model][63:0]);
          exp_rd[desc_ctx] = exp_rd[desc_ctx] + 1;
        end
        if (desc_data[7:0] == D_JOB_END) begin
          end_sent[desc_ctx] = end_sent[desc_ctx] + 1;
          jend_due[desc_ctx] = cycle + 3 + ($urandom % 20);
        end
      end
    end
  end

  // parameter slot writes are checked against host memory
  integer prm_addr_now[0:CTXS-1];
  integer prm_beats_seen[0:CTXS-1];
  integer prm_q[0:CTXS*8-1];
  integer prm_q_wr[0:CTXS-1];
  integer prm_q_rd[0:CTXS-1];

  always @(posedge clk) begin
    if (rst_n && prm_wr_valid) begin
      prm_beats_seen[prm_wr_ctx] = prm_beats_seen[prm_wr_ctx] + 1;
      if (prm_wr_data !== mem[prm_addr_now[prm_wr_ctx] / 64 + prm_wr_beat])
        fail2("parameter beat", prm_wr_ctx, prm_wr_data[63:0], mem[prm_addr_now[prm_wr_ctx]/64+prm_wr_beat][63:0]);
      if (!job_active[prm_wr_ctx]) fail2("parameter beat without admission", prm_wr_ctx, 0, 1);
    end
  end

  // MEMORY MANAGER MODEL
  // The request of a context being killed is answered at once and reserves nothing.
  integer free_pages = POOL_PAGES;
  integer reserved[0:CTXS-1];
  integer rel_pending = -1;
  integer rel_due = 0;
  integer grant_pct = 50;
  integer void_answers = 0;

  always @(negedge clk) begin
    adm_req_ready = adm_req_valid && ((kill_valid && (kill_ctx == adm_req_ctx)) ||
        ((adm_req_pages <= free_pages) && (($urandom % 100) < grant_pct)));
    jrel_ready = (rel_pending < 0) && (($urandom % 100) < 70);
    jrel_done = (rel_pending >= 0) && (rel_due <= cycle);
  end

  always @(posedge clk) begin
    if (rst_n && adm_req_valid && adm_req_ready && kill_valid && (kill_ctx == adm_req_ctx)) begin
      void_answers = void_answers + 1;
      if (prm_q_rd[adm_req_ctx] != prm_q_wr[adm_req_ctx]) prm_q_rd[adm_req_ctx] = prm_q_rd[adm_req_ctx] + 1;
    end else if (rst_n && adm_req_valid && adm_req_ready) begin
      if (!spm_init_done) fail2("admission before init done", adm_req_ctx, 1, 0);
      free_pages = free_pages - adm_req_pages;
      reserved[adm_req_ctx] = reserved[adm_req_ctx] + adm_req_pages;
      grant_cycle[adm_req_ctx] = cycle;
      grant_order[grants%256] = adm_req_ctx;
      grant_pages[grants%256] = adm_req_pages;
      grants = grants + 1;
      prm_beats_seen[adm_req_ctx] = 0;
      if (prm_q_rd[adm_req_ctx] == prm_q_wr[adm_req_ctx]) begin
        fail2("unexpected admission", adm_req_ctx, adm_req_pages, 0);
      end else begin
        prm_addr_now[adm_req_ctx] = prm_q[adm_req_ctx*8+(prm_q_rd[adm_req_ctx]%8)];
        prm_q_rd[adm_req_ctx] = prm_q_rd[adm_req_ctx] + 1;
      end
    end
    if (rst_n && jrel_done) begin
      free_pages = free_pages + reserved[rel_pending];
      reserved[rel_pending] = 0;
      rel_pending = -1;
    end
    if (rst_n && jrel_valid && jrel_ready) begin
      if (rel_pending >= 0) fail2("second release in flight", jrel_ctx, rel_pending, -1);
      rel_pending = jrel_ctx;
      rel_due = cycle + 2 + ($urandom % 12);
    end
  end

  // RELIABILITY MODEL
  // A fault report starts a kill, and the context shows fault_wait from the cycle after the report
  // until kill_done. The units acknowledge without waiting for bursts on the bus. The context's own
  // bursts are the DMA model's ring bursts and hold_bursts, which a test sets to keep them out, and
  // drain_hold keeps kill_done back.
  reg [15:0] hold_bursts = 16'd0;

  genvar gb;
  generate
    for (gb = 0; gb < CTXS; gb = gb + 1) begin : g_bursts
      assign unit_bursts[gb] = (outstanding[gb] != 0) || hold_bursts[gb] ||
          (ring_rsp_valid && (ring_rsp_ctx == gb));
    end
  endgenerate

  integer flt_count[0:CTXS-1];
  reg [7:0] flt_last[0:CTXS-1];
  integer kill_request[0:CTXS-1];
  reg [7:0] kill_request_code[0:CTXS-1];
  integer drain_hold = 0;
  integer kills = 0;
  integer kc;
  integer kill_phase = 0;  // 0 idle, 1 waiting for acknowledge, 2 waiting for drain
  integer kill_wait;

  always @(posedge clk) begin
    if (rst_n && flt_valid) begin
      flt_count[flt_ctx] = flt_count[flt_ctx] + 1;
      flt_last[flt_ctx] = flt_code;
      if (!killing[flt_ctx] && !kill_request[flt_ctx]) begin
        kill_request[flt_ctx] = 1;
        kill_request_code[flt_ctx] = flt_code;
        fault_wait[flt_ctx] <= 1'b1;
      end
    end
    if (rst_n && kill_done) fault_wait[kill_ctx] <= 1'b0;
    if (rst_n && rec_evt_valid) begin
      events[rec_evt_ctx] = events[rec_evt_ctx] + 1;
      if (rec_evt_fault) fault_events[rec_evt_ctx] = fault_events[rec_evt_ctx] + 1;
    end
  end

  always @(negedge clk) begin
    kill_done = 1'b0;
    if (rst_n) begin
      case (kill_phase)
        0: begin
          for (kc = CTXS - 1; kc >= 0; kc = kc - 1) begin
            if (kill_request[kc]) kill_ctx = kc;
          end
          if (kill_request[kill_ctx]) begin
            kill_request[kill_ctx] = 0;
            killing[kill_ctx] = 1;
            kill_code = kill_request_code[kill_ctx];
            kill_valid = 1'b1;
            kill_phase = 1;
            kill_cycle[kill_ctx] = cycle;
            jend_due[kill_ctx] = -1;
            busy_until[kill_ctx] = cycle + 3;
            kills = kills + 1;
          end
        end
        1: begin
          if (kill_ack) begin
            kill_valid = 1'b0;
            kill_phase = 2;
            kill_wait = cycle + 20;
          end
        end
        default: begin
          if ((kill_wait <= cycle) && !drain_hold) begin
            kill_done = 1'b1;
            free_pages = free_pages + reserved[kill_ctx];
            reserved[kill_ctx] = 0;
            killing[kill_ctx] = 0;
            exp_rd[kill_ctx] = exp_wr[kill_ctx];
            kill_phase = 0;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst_n && kill_ack && !kill_valid) fail2("kill_ack without kill_valid", kill_ctx, 1, 0);
  end

  // JOB BUILDING
  function automatic [511:0] random_beat(input integer dummy);
    integer w;
    begin
      for (w = 0; w < 16; w = w + 1) random_beat[w*32+:32] = $urandom;
    end
  endfunction

  function automatic [511:0] desc_job_begin(input [31:0] job, input [11:0] peak, input [47:0] paddr);
    begin
      desc_job_begin = 512'd0;
      desc_job_begin[7:0] = D_JOB_BEGIN;
      desc_job_begin[63:32] = job;
      desc_job_begin[75:64] = peak;
      desc_job_begin[159:128] = paddr[31:0];
      desc_job_begin[175:160] = paddr[47:32];
    end
  endfunction

  function automatic [511:0] desc_job_end(input integer dummy);
    begin
      desc_job_end = 512'd0;
      desc_job_end[7:0] = D_JOB_END;
    end
  endfunction

  function automatic [511:0] desc_body(input integer dummy);
    reg [511:0] d;
    begin
      d = random_beat(0);
      d[31:8] = 24'd0;
      if (($urandom % 2) == 0) d[7:0] = D_UOP;
      else d[7:0] = D_CMULT + ($urandom % 12);
      desc_body = d;
    end
  endfunction

  // parameter block: header and primes, with overrides for the fault cases
  task automatic write_params(input [47:0] paddr, input integer logn, input integer primes);
    reg [511:0] beat;
    integer p;
    begin
      beat = 512'd0;
      beat[31:0] = logn;
      beat[63:32] = primes;
      beat[95:64] = 6;
      beat[127:96] = 3;
      mem[paddr/64] = beat;
      for (p = 0; p < primes; p = p + 1) begin
        beat = random_beat(0);
        beat[31:0] = 32'h4000_0000 + ($urandom % 32'h3FFF_0000);
        mem[paddr/64+1+p] = beat;
      end
    end
  endtask

  task automatic ring_push(input integer c, input [511:0] d);
    begin
      mem[ring_base(c)/64+tail[c]] = d;
      tail[c] = (tail[c] + 1) % RING_SIZE;
    end
  endtask

  task automatic wait_ring_space(input integer c, input integer length);
    reg [31:0] head;
    integer used;
    begin
      used = RING_SIZE;
      while (used + length > RING_SIZE - 1) begin
        ctx_read(c, R_RING_HEAD, head);
        used = (tail[c] - head + RING_SIZE) % RING_SIZE;
        if (used + length > RING_SIZE - 1) repeat (20) @(negedge clk);
      end
    end
  endtask

  // OUTCOMES
  localparam RUNS = 0;  // completes with an OK record
  localparam REJECTED = 1;  // rejected for quota
  localparam FAULTS_EARLY = 2;  // admitted, faults before its descriptors flow
  localparam FAULTS_LATE = 3;  // descriptors flow, record decided by the caller
  localparam NOT_ADMITTED = 4;  // faults before admission
  task automatic submit_job(input integer c, input integer body, input [11:0] peak,
                            input integer outcome, input integer logn, input integer exact_stream);
    reg [511:0] d;
    reg [47:0] paddr;
    integer n;
    integer count;
    reg [31:0] job;
    begin
      job = {c[7:0], 24'd0} | jobs[c];
      paddr = param_base(c, jobs[c]);
      jobs[c] = jobs[c] + 1;
      write_params(paddr, logn, 1 + ($urandom % 16));
      wait_ring_space(c, body + 2);
      if ((outcome != REJECTED) && (outcome != NOT_ADMITTED)) begin
        prm_q[c*8+(prm_q_wr[c]%8)] = paddr;
        prm_q_wr[c] = prm_q_wr[c] + 1;
      end
      ring_push(c, desc_job_begin(job, peak, paddr));
      for (n = 0; n < body; n = n + 1) begin
        d = desc_body(0);
        ring_push(c, d);
        if ((outcome == RUNS) || (outcome == FAULTS_LATE)) expect_desc(c, d);
      end
      d = desc_job_end(0);
      ring_push(c, d);
      if ((outcome == RUNS) || (outcome == FAULTS_LATE)) expect_desc(c, d);
      count = body + 2;
      if (outcome == RUNS)
        expect_record(c, ST_OK, F_NONE, job, count, tail[c], peak, CYC_JEND, exact_stream);
      if (outcome == REJECTED)
        expect_record(c, ST_QUOTA, F_QUOTA, job, 1, (tail[c] - body - 1 + RING_SIZE) % RING_SIZE,
                      peak, CYC_ZERO, 1);
      ctx_write(c, R_RING_TAIL, tail[c]);
    end
  endtask

  task automatic wait_records(input integer c, input integer timeout);
    integer limit;
    begin
      limit = cycle + timeout;
      while ((er_rd[c] != er_wr[c]) && (cycle < limit)) @(negedge clk);
      if (er_rd[c] != er_wr[c]) fail2("records missing", c, er_wr[c] - er_rd[c], 0);
      while ((outstanding[c] != 0) && (cycle < limit)) @(negedge clk);
      repeat (4) @(negedge clk);
    end
  endtask

  // The host consumes records as they arrive.
  integer cc;

  integer consume_hold[0:CTXS-1];

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && !bus_busy) begin
        for (cc = 0; cc < CTXS; cc = cc + 1) begin
          if ((records[cc] > 0) && !consume_hold[cc]) begin
            records[cc] = 0;
            ctx_write(cc, R_CPL_HEAD, cpl_idx[cc]);
          end
        end
      end
    end
  end

  task automatic program_context(input integer c, input integer quota);
    begin
      ctx_write(c, R_RING_BASE_LO, ring_base(c));
      ctx_write(c, R_RING_BASE_HI, 0);
      ctx_write(c, R_RING_SIZE, RING_LOG);
      ctx_write(c, R_CPL_BASE_LO, cpl_base(c));
      ctx_write(c, R_CPL_SIZE, CPL_LOG);
      ctx_write(c, R_QUOTA, quota);
      ctx_write(c, R_RD_BASE_LO, 32'h0);
      ctx_write(c, R_RD_LIMIT_LO, 32'h0010_0000);
      ctx_write(c, R_WR_BASE_LO, 32'h0);
      ctx_write(c, R_WR_LIMIT_LO, 32'h0010_0000);
    end
  endtask

  task automatic clear_fault(input integer c);
    reg [31:0] head;
    begin
      expect_state(c, 3'd6);
      ctx_write(c, R_FAULT_CLEAR, 1);
      expect_state(c, 3'd0);
      ctx_read(c, R_RING_HEAD, head);
      if (head !== tail[c]) fail2("head after fault clear", c, head, tail[c]);
      exp_rd[c] = exp_wr[c];
      prm_q_rd[c] = prm_q_wr[c];
    end
  endtask

  task automatic wait_grants(input integer count, input integer timeout);
    integer limit;
    begin
      limit = cycle + timeout;
      while ((grants < count) && (cycle < limit)) @(negedge clk);
    end
  endtask

  task automatic wait_end_sent(input integer c, input integer count, input integer timeout);
    integer limit;
    begin
      limit = cycle + timeout;
      while ((end_sent[c] < count) && (cycle < limit)) @(negedge clk);
      if (end_sent[c] < count) fail2("JOB_END not sent", c, end_sent[c], count);
    end
  endtask

  // Everything the models remember about the block is dropped with its reset.
  task automatic reset_models;
    integer r;
    begin
      for (r = 0; r < CTXS; r = r + 1) begin
        exp_wr[r] = 0;
        exp_rd[r] = 0;
        er_wr[r] = 0;
        er_rd[r] = 0;
        cpl_idx[r] = 0;
        cpl_phase[r] = 1;
        records[r] = 0;
        tail[r] = 0;
        outstanding[r] = 0;
        busy_until[r] = 0;
        jend_due[r] = -1;
        hold_jend[r] = 0;
        killing[r] = 0;
        kill_request[r] = 0;
        reserved[r] = 0;
        prm_q_wr[r] = 0;
        prm_q_rd[r] = 0;
      end
      for (r = 0; r < SLOTS; r = r + 1) slot_valid[r] = 1'b0;
      free_pages = POOL_PAGES;
      rel_pending = -1;
      kill_phase = 0;
      kill_valid = 1'b0;
      drain_hold = 0;
      hold_bursts = 16'd0;
      fault_wait = 16'd0;
      spm_init_done = 1'b0;
    end
  endtask

  // MAIN SEQUENCE
  integer c;
  integer n;
  integer n0;
  integer n1;
  integer base_grants;
  integer attempts;
  integer faults_seen;
  integer oks_seen;
  integer rec_before;
  reg [31:0] value;

  initial begin
    seed = 1729;
    value = $urandom(seed);
    for (c = 0; c < CTXS; c = c + 1) begin
      exp_wr[c] = 0;
      exp_rd[c] = 0;
      loose[c] = 0;
      er_wr[c] = 0;
      er_rd[c] = 0;
      cpl_idx[c] = 0;
      cpl_phase[c] = 1;
      records[c] = 0;
      events[c] = 0;
      fault_events[c] = 0;
      tail[c] = 0;
      jobs[c] = 1;
      desc_err_pct[c] = 0;
      force_prm_err[c] = 0;
      force_rec_err[c] = 0;
      outstanding[c] = 0;
      desc_fetches[c] = 0;
      prm_fetches[c] = 0;
      busy_until[c] = 0;
      jend_due[c] = -1;
      hold_jend[c] = 0;
      end_sent[c] = 0;
      killing[c] = 0;
      desc_seen[c] = 0;
      prm_beats_seen[c] = 0;
      reserved[c] = 0;
      flt_count[c] = 0;
      kill_request[c] = 0;
      grant_cycle[c] = 0;
      prm_q_wr[c] = 0;
      prm_q_rd[c] = 0;
      consume_hold[c] = 0;
      jend_cycle[c] = 0;
      kill_cycle[c] = 0;
    end
    for (n = 0; n < MEM_BEATS; n = n + 1) mem[n] = 512'd0;
    for (n = 0; n < SLOTS; n = n + 1) slot_valid[n] = 1'b0;

    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // SETUP
    // Register access and a doorbell work before init done, and the job waits for it.
    for (c = 0; c < 6; c = c + 1) program_context(c, 100);
    ctx_write(2, R_QUOTA, 20);
    submit_job(0, 4, 12'd8, RUNS, 12, 1);
    repeat (200) @(negedge clk);
    if (grants != 0) fail2("admitted before init done", 0, grants, 0);
    spm_init_done = 1'b1;
    wait_records(0, 5000);

    // BASIC JOBS IN TWO CONTEXTS ACROSS THE RING WRAP
    fork
      begin
        for (n0 = 0; n0 < 4; n0 = n0 + 1) submit_job(0, 5 + ($urandom % 20), 12'd10 + ($urandom % 30), RUNS, 12, 1);
      end
      begin
        for (n1 = 0; n1 < 4; n1 = n1 + 1) submit_job(1, 5 + ($urandom % 20), 12'd10 + ($urandom % 30), RUNS, 13, 1);
      end
    join
    wait_records(0, 20000);
    wait_records(1, 20000);
    if (free_pages != POOL_PAGES) fail2("pages after basic jobs", 0, free_pages, POOL_PAGES);
    if (events[0] != 5 || events[1] != 4) fail2("record events", 0, events[0] * 16 + events[1], 5 * 16 + 4);

    // ADMISSION ORDER
    // A1 (ctx 0, 60 pages) runs long with A2 queued behind it in the ring, B (ctx 1, 30) is admitted
    // past the waiting A2, C (ctx 3, 50) does not fit, and D (ctx 4, 5) and then E (ctx 5, 5) must
    // wait behind C and leave in their arrival order.
    base_grants = grants;
    hold_jend[0] = 1;
    submit_job(0, 6, 12'd60, RUNS, 12, 1);
    submit_job(0, 3, 12'd10, RUNS, 12, 1);
    wait_grants(base_grants + 1, 5000);
    hold_jend[1] = 1;
    submit_job(1, 4, 12'd30, RUNS, 12, 1);
    wait_grants(base_grants + 2, 5000);
    if (grant_order[(base_grants+1)%256] !== 4'd1) fail2("B admitted", 1, grant_order[(base_grants+1)%256], 1);
    submit_job(3, 4, 12'd50, RUNS, 12, 1);
    repeat (300) @(negedge clk);
    submit_job(4, 4, 12'd5, RUNS, 12, 1);
    repeat (200) @(negedge clk);
    submit_job(5, 4, 12'd5, RUNS, 12, 1);
    repeat (200) @(negedge clk);
    if (grants != base_grants + 2) fail2("admitted past the head", 4, grants, base_grants + 2);
    hold_jend[1] = 0;
    repeat (300) @(negedge clk);
    if (grants != base_grants + 2) fail2("admitted past the head after B", 4, grants, base_grants + 2);
    hold_jend[0] = 0;
    wait_grants(base_grants + 6, 10000);
    if (grants != base_grants + 6) fail2("admissions", 0, grants, base_grants + 6);
    if (grant_order[(base_grants+2)%256] !== 4'd3) fail2("third admission", 3, grant_order[(base_grants+2)%256], 3);
    if (grant_order[(base_grants+3)%256] !== 4'd4) fail2("fourth admission", 4, grant_order[(base_grants+3)%256], 4);
    if (grant_order[(base_grants+4)%256] !== 4'd5) fail2("fifth admission", 5, grant_order[(base_grants+4)%256], 5);
    if (grant_order[(base_grants+5)%256] !== 4'd0) fail2("sixth admission", 0, grant_order[(base_grants+5)%256], 0);
    for (c = 0; c < 6; c = c + 1) wait_records(c, 20000);
    if (free_pages != POOL_PAGES) fail2("pages after admission test", 0, free_pages, POOL_PAGES);

    // QUOTA REJECTION
    // E asks 50 pages against a quota of 20, so it completes at once and its body is skipped.
    base_grants = grants;
    submit_job(2, 6, 12'd50, REJECTED, 12, 1);
    submit_job(2, 5, 12'd10, RUNS, 12, 1);
    wait_records(2, 10000);
    if (grants != base_grants + 1) fail2("quota job admitted", 2, grants, base_grants + 1);
    if (grant_pages[base_grants%256] !== 12'd10) fail2("quota admission pages", 2, grant_pages[base_grants%256], 10);
    expect_state(2, 3'd0);

    // ABORT WITH THE RECORD HELD UNTIL THE DRAIN
    hold_jend[1] = 1;
    n = end_sent[1];
    submit_job(1, 5, 12'd20, FAULTS_LATE, 12, 1);
    wait_end_sent(1, n + 1, 5000);
    expect_record(1, ST_FAULT, F_ABORT, {8'd1, 24'd0} | (jobs[1] - 1), 7, tail[1], 12'd20, CYC_KILL, 1);
    drain_hold = 1;
    rec_before = er_rd[1];
    ctx_write(1, R_ABORT, 1);
    while (kill_phase != 2) @(negedge clk);
    repeat (300) @(negedge clk);
    if (er_rd[1] != rec_before) fail2("record before the drain", 1, er_rd[1], rec_before);
    expect_state(1, 3'd5);
    ctx_write(1, R_FAULT_CLEAR, 1);
    expect_state(1, 3'd5);
    ctx_write(1, R_ABORT, 1);
    if (flt_count[1] != 1) fail2("abort reports", 1, flt_count[1], 1);
    drain_hold = 0;
    hold_jend[1] = 0;
    wait_records(1, 5000);
    ctx_read(1, R_STATUS, value);
    if (value[15:8] !== F_ABORT) fail2("fault code in status", 1, value[15:8], F_ABORT);
    if (fault_events[1] != 1) fail2("fault events", 1, fault_events[1], 1);
    clear_fault(1);
    submit_job(1, 8, 12'd20, RUNS, 12, 1);
    wait_records(1, 10000);
    if (free_pages != POOL_PAGES) fail2("pages after abort", 1, free_pages, POOL_PAGES);

    // ABORT OF THE QUEUE HEAD WAITING FOR PAGES
    // Context 1 holds 90 of the 100 pages and context 5 waits at the head for 20. The abort of
    // context 5 must give its record within 5,000 cycles while context 1 still holds its pages.
    hold_jend[1] = 1;
    base_grants = grants;
    submit_job(1, 4, 12'd90, RUNS, 12, 1);
    wait_grants(base_grants + 1, 5000);
    submit_job(5, 3, 12'd20, NOT_ADMITTED, 12, 1);
    expect_record(5, ST_FAULT, F_ABORT, {8'd5, 24'd0} | (jobs[5] - 1), 1,
                  (tail[5] - 4 + RING_SIZE) % RING_SIZE, 12'd20, CYC_ZERO, 1);
    repeat (300) @(negedge clk);
    expect_state(5, 3'd1);
    ctx_write(5, R_ABORT, 1);
    wait_records(5, 5000);
    if (grants != base_grants + 1) fail2("killed head admitted", 5, grants, base_grants + 1);
    if (reserved[1] != 90) fail2("holder's pages before the record of the killed head", 1, reserved[1], 90);
    clear_fault(5);
    hold_jend[1] = 0;
    wait_records(1, 5000);
    if (free_pages != POOL_PAGES) fail2("pages after the killed head", 5, free_pages, POOL_PAGES);

    // RECORD HELD FOR THE CONTEXT'S OWN BURSTS
    // The kill of context 1 completes while bursts of the context are still out. Its record waits
    // for them, and context 0 runs a job to its record meanwhile.
    hold_jend[1] = 1;
    n = end_sent[1];
    submit_job(1, 5, 12'd20, FAULTS_LATE, 12, 1);
    wait_end_sent(1, n + 1, 5000);
    expect_record(1, ST_FAULT, F_ABORT, {8'd1, 24'd0} | (jobs[1] - 1), 7, tail[1], 12'd20, CYC_KILL, 1);
    hold_bursts[1] = 1'b1;
    rec_before = er_rd[1];
    n = kills;
    ctx_write(1, R_ABORT, 1);
    while ((kills == n) || killing[1]) @(negedge clk);
    submit_job(0, 5, 12'd10, RUNS, 12, 1);
    wait_records(0, 5000);
    repeat (200) @(negedge clk);
    if (er_rd[1] != rec_before) fail2("record before the context's bursts drained", 1, er_rd[1], rec_before);
    expect_state(1, 3'd5);
    hold_bursts[1] = 1'b0;
    hold_jend[1] = 0;
    wait_records(1, 5000);
    clear_fault(1);

    // KILL WITH A RING REQUEST HELD AT THE PORT
    // Context 3 runs a job, and a descriptor fetch of its next job waits at the ring port while
    // the DMA model takes nothing. The abort is acknowledged without that request being taken.
    // The request is then served unchanged, and the fault record waits for its data.
    hold_jend[3] = 1;
    n = end_sent[3];
    submit_job(3, 4, 12'd10, FAULTS_LATE, 12, 1);
    wait_end_sent(3, n + 1, 5000);
    expect_record(3, ST_FAULT, F_ABORT, {8'd3, 24'd0} | (jobs[3] - 1), 6, tail[3], 12'd10, CYC_KILL, 1);
    ring_hold = 1'b1;
    repeat (100) @(negedge clk);
    submit_job(3, 2, 12'd10, NOT_ADMITTED, 12, 1);
    n = 0;
    while (!(ring_req_valid && (ring_req_ctx == 3)) && (n < 500)) begin
      @(negedge clk);
      n = n + 1;
    end
    if (!(ring_req_valid && (ring_req_ctx == 3))) fail2("no ring request of context 3 held", 3, n, 0);
    rec_before = er_rd[3];
    n = kills;
    ctx_write(3, R_ABORT, 1);
    n0 = cycle;
    while (((kills == n) || killing[3]) && (cycle - n0 < 400)) @(negedge clk);
    $display("kill with a ring request held done after %0d cycles", cycle - n0);
    if (killing[3] || (kills == n)) fail2("kill waited for the ring port", 3, cycle - n0, 0);
    repeat (200) @(negedge clk);
    if (!(ring_req_valid && (ring_req_ctx == 3) && (ring_req_kind == KIND_DESC)))
      fail2("held ring request changed", 3, ring_req_kind, KIND_DESC);
    if (er_rd[3] != rec_before) fail2("record before the held request", 3, er_rd[3], rec_before);
    expect_state(3, 3'd5);
    ring_hold = 1'b0;
    hold_jend[3] = 0;
    wait_records(3, 5000);
    clear_fault(3);

    // FAULT WAITING AT JOB_END
    // A watchdog fault of context 2 waits while the kill of context 1 is held. The JOB_END of the
    // faulted job retires meanwhile, so the job ends with the fault record alone, and the next job
    // in the ring is not taken before the kill.
    hold_jend[2] = 1;
    n = end_sent[2];
    submit_job(2, 4, 12'd10, FAULTS_LATE, 12, 1);
    wait_end_sent(2, n + 1, 5000);
    expect_record(2, ST_FAULT, F_WATCHDOG, {8'd2, 24'd0} | (jobs[2] - 1), 6, tail[2], 12'd10, CYC_JEND, 1);
    hold_jend[1] = 1;
    n = end_sent[1];
    submit_job(1, 3, 12'd10, FAULTS_LATE, 12, 1);
    wait_end_sent(1, n + 1, 5000);
    expect_record(1, ST_FAULT, F_ABORT, {8'd1, 24'd0} | (jobs[1] - 1), 5, tail[1], 12'd10, CYC_KILL, 1);
    drain_hold = 1;
    ctx_write(1, R_ABORT, 1);
    while (kill_phase != 2) @(negedge clk);
    kill_request_code[2] = F_WATCHDOG;
    kill_request[2] = 1;
    fault_wait[2] = 1'b1;
    repeat (2) @(negedge clk);
    hold_jend[2] = 0;
    while (jend_due[2] >= 0) @(negedge clk);
    base_grants = grants;
    rec_before = er_rd[2];
    submit_job(2, 3, 12'd5, NOT_ADMITTED, 12, 1);
    repeat (300) @(negedge clk);
    if (er_rd[2] != rec_before) fail2("record while the fault waits", 2, er_rd[2], rec_before);
    if (grants != base_grants) fail2("job taken while a fault waits", 2, grants, base_grants);
    expect_state(2, 3'd5);
    drain_hold = 0;
    hold_jend[1] = 0;
    wait_records(1, 5000);
    wait_records(2, 5000);
    if (grants != base_grants) fail2("job taken before the fault clear", 2, grants, base_grants);
    clear_fault(1);
    clear_fault(2);
    submit_job(2, 4, 12'd10, RUNS, 12, 1);
    wait_records(2, 10000);
    if (free_pages != POOL_PAGES) fail2("pages after the waiting fault", 2, free_pages, POOL_PAGES);

    // PARAMETER AND ADDRESS FAULTS
    submit_job(4, 3, 12'd5, FAULTS_EARLY, 9, 1);
    expect_record(4, ST_FAULT, F_PARAM, {8'd4, 24'd0} | (jobs[4] - 1), 1,
                  (tail[4] - 4 + RING_SIZE) % RING_SIZE, 12'd5, CYC_KILL, 1);
    wait_records(4, 5000);
    clear_fault(4);
    ctx_write(4, R_RD_LIMIT_LO, 32'h0004_0000);
    submit_job(4, 3, 12'd5, NOT_ADMITTED, 12, 1);
    expect_record(4, ST_FAULT, F_ADDR, {8'd4, 24'd0} | (jobs[4] - 1), 1,
                  (tail[4] - 4 + RING_SIZE) % RING_SIZE, 12'd5, CYC_ZERO, 1);
    wait_records(4, 5000);
    clear_fault(4);
    ctx_write(4, R_RD_LIMIT_LO, 32'h0010_0000);
    force_prm_err[4] = 1;
    submit_job(4, 3, 12'd5, FAULTS_EARLY, 12, 1);
    expect_record(4, ST_FAULT, F_RING_BUS, 0, 0, 0, 0, CYC_ANY, 0);
    wait_records(4, 5000);
    clear_fault(4);
    force_rec_err[4] = 1;
    submit_job(4, 3, 12'd5, FAULTS_LATE, 12, 1);
    expect_record(4, ST_FAULT, F_RING_BUS, 0, 0, 0, 0, CYC_ANY, 0);
    wait_records(4, 5000);
    clear_fault(4);
    submit_job(4, 3, 12'd5, RUNS, 12, 1);
    wait_records(4, 5000);
    if (free_pages != POOL_PAGES) fail2("pages after parameter faults", 4, free_pages, POOL_PAGES);

    // RING FETCH ERRORS
    // Context 3 sees random error responses on its descriptor fetches while context 0 keeps running.
    desc_err_pct[3] = 20;
    loose[3] = 1;
    faults_seen = 0;
    oks_seen = 0;
    fork
      begin
        for (attempts = 0; attempts < 12; attempts = attempts + 1) begin
          rec_before = events[3];
          submit_job(3, 20, 12'd10, FAULTS_LATE, 12, 1);
          while (events[3] == rec_before) @(negedge clk);
          repeat (40) @(negedge clk);
          if (last_status[3] == ST_FAULT) begin
            faults_seen = faults_seen + 1;
            if (last_code[3] !== F_RING_BUS) fail2("fetch fault code", 3, last_code[3], F_RING_BUS);
            clear_fault(3);
          end else begin
            oks_seen = oks_seen + 1;
          end
        end
      end
      begin
        for (n0 = 0; n0 < 6; n0 = n0 + 1) submit_job(0, 10, 12'd20, RUNS, 12, 1);
        wait_records(0, 30000);
      end
    join
    desc_err_pct[3] = 0;
    loose[3] = 0;
    if (faults_seen == 0 || oks_seen == 0) fail2("fetch error mix", 3, faults_seen, oks_seen);

    // HALT
    ctx_halt[0] = 1'b1;
    repeat (10) @(negedge clk);
    ctx_read(0, R_STATUS, value);
    if (!value[3]) fail2("halted status", 0, value, 8);
    n = desc_fetches[0];
    submit_job(0, 4, 12'd5, RUNS, 12, 1);
    repeat (300) @(negedge clk);
    if (desc_fetches[0] != n) fail2("fetch while halted", 0, desc_fetches[0], n);
    ctx_halt[0] = 1'b0;
    wait_records(0, 5000);
    if (!ring_idle) fail2("ring idle at the end", 0, ring_idle, 1);

    // COMPLETION RING FULL
    // With software not reading, the sixteenth record of context 2 waits for a slot, and ring
    // reprogramming is ignored meanwhile.
    consume_hold[2] = 1;
    ctx_write(2, R_QUOTA, 100);
    rec_before = events[2];
    for (n = 0; n < CPL_SIZE; n = n + 1) submit_job(2, 1, 12'd2, RUNS, 12, 1);
    n = 0;
    while ((events[2] < rec_before + CPL_SIZE - 1) && (n < 20000)) begin
      @(negedge clk);
      n = n + 1;
    end
    repeat (300) @(negedge clk);
    if (events[2] != rec_before + CPL_SIZE - 1) fail2("records into a full ring", 2, events[2] - rec_before, CPL_SIZE - 1);
    expect_state(2, 3'd4);
    ctx_write(2, R_RING_SIZE, RING_LOG + 1);
    ctx_read(2, R_RING_SIZE, value);
    if (value !== RING_LOG) fail2("ring size written while busy", 2, value, RING_LOG);
    ctx_read(2, R_CPL_INDEX, value);
    if (value[15:0] !== (cpl_idx[2] % CPL_SIZE)) fail2("completion index", 2, value, cpl_idx[2]);
    consume_hold[2] = 0;
    wait_records(2, 5000);
    if (events[2] != rec_before + CPL_SIZE) fail2("records after the ring drained", 2, events[2] - rec_before, CPL_SIZE);
    ctx_read(2, R_CPL_INDEX, value);
    if (value[16] !== cpl_phase[2][0]) fail2("completion phase", 2, value[16], cpl_phase[2]);

    // RESET IN MID-TRAFFIC
    // Jobs in two contexts are cut by a reset of the block and its models. A register write in the
    // first cycle after reset is taken, and new jobs then wait for init done and run.
    submit_job(0, 20, 12'd20, RUNS, 12, 1);
    submit_job(1, 20, 12'd20, RUNS, 12, 1);
    repeat (80) @(negedge clk);
    while (bus_busy) @(negedge clk);
    bus_busy = 1'b1;
    rst_n = 1'b0;
    reset_models();
    @(negedge clk);
    for (n = 0; n < 3; n = n + 1) begin
      @(negedge clk);
      if (ring_req_valid || desc_valid || adm_req_valid || jrel_valid || flt_valid || prm_wr_valid ||
          kill_ack || rec_evt_valid || (job_active != 16'd0))
        fail2("output active in reset", 0, {ring_req_valid, desc_valid, adm_req_valid, jrel_valid}, 0);
    end
    rst_n = 1'b1;
    reg_wr_valid = 1'b1;
    reg_addr = creg(0, R_RING_BASE_LO);
    reg_wdata = ring_base(0);
    @(negedge clk);
    reg_wr_valid = 1'b0;
    reg_rd_valid = 1'b1;
    @(negedge clk);
    reg_rd_valid = 1'b0;
    if (reg_rdata !== ring_base(0)) fail2("first write after reset", 0, reg_rdata, ring_base(0));
    bus_busy = 1'b0;
    for (c = 0; c < 2; c = c + 1) program_context(c, 100);

    // Context 2 keeps the reset sizes of both rings, so its record index counts from the reset
    // value of the consumed index with no ring size write to clear it.
    ctx_write(2, R_RING_BASE_LO, ring_base(2));
    ctx_write(2, R_CPL_BASE_LO, cpl_base(2));
    ctx_write(2, R_QUOTA, 100);
    ctx_write(2, R_RD_LIMIT_LO, 32'h0010_0000);
    ctx_write(2, R_WR_LIMIT_LO, 32'h0010_0000);
    ctx_read(2, R_RING_SIZE, value);
    if (value !== 32'd4) fail2("ring size after reset", 2, value, 4);
    ctx_read(2, R_CPL_SIZE, value);
    if (value !== CPL_LOG) fail2("completion ring size after reset", 2, value, CPL_LOG);

    base_grants = grants;
    submit_job(0, 6, 12'd10, RUNS, 12, 1);
    submit_job(1, 6, 12'd10, RUNS, 13, 1);
    submit_job(2, 6, 12'd10, RUNS, 12, 1);
    repeat (100) @(negedge clk);
    if (grants != base_grants) fail2("admitted before init done after reset", 0, grants, base_grants);
    spm_init_done = 1'b1;
    wait_records(0, 10000);
    wait_records(1, 10000);
    wait_records(2, 10000);
    if (free_pages != POOL_PAGES) fail2("pages after reset", 0, free_pages, POOL_PAGES);

    if (void_answers == 0) fail2("no admission answered for a killed context", 0, 0, 1);
    if (errors == 0) $display("PASS ctx (%0d admissions, %0d answered for a kill, %0d kills, %0d fetch faults)", grants, void_answers, kills, faults_seen);
    else $display("FAIL ctx %0d errors", errors);
    $finish;
  end

endmodule
