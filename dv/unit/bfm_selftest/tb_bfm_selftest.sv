module tb_bfm_selftest_master #(
    parameter int          ID_WIDTH     = 6,
    parameter logic [63:0] WINDOW_BASE  = 64'h0,
    parameter int          WINDOW_BEATS = 1024,
    parameter int          DEPTH        = 16
) (
    input  logic                clk,
    input  logic                rst_n,
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [ID_WIDTH-1:0] m_axi_awid,
    output logic [        47:0] m_axi_awaddr,
    output logic [         7:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    output logic [       511:0] m_axi_wdata,
    output logic [        63:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    input  logic [ID_WIDTH-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    output logic [ID_WIDTH-1:0] m_axi_arid,
    output logic [        47:0] m_axi_araddr,
    output logic [         7:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready,
    input  logic [ID_WIDTH-1:0] m_axi_rid,
    input  logic [       511:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast
);

  localparam int IDS = 1 << ID_WIDTH;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam int PAGE_BEATS = 64;

  int errors = 0;
  int rd_done = 0;
  int wr_done = 0;
  int reordered = 0;
  int interleaved = 0;
  int rready_pct = 100;
  int bready_pct = 100;
  bit allow_interleave = 0;
  logic [511:0] shadow[WINDOW_BEATS];

  // EXPECTED RESPONSES PER ID
  logic [63:0] rd_addr_q[IDS][DEPTH];
  logic [7:0] rd_len_q[IDS][DEPTH];
  logic [1:0] rd_resp_q[IDS][DEPTH];
  int rd_seq_q[IDS][DEPTH];
  int rd_head[IDS];
  int rd_count[IDS];
  int rd_beat[IDS];
  logic [1:0] b_resp_q[IDS][DEPTH];
  int b_head[IDS];
  int b_count[IDS];
  int rd_pending = 0;
  int b_pending = 0;
  int rd_sequence = 0;
  int completed_max = -1;
  int current_id = -1;

  initial begin
    m_axi_awvalid = 0;
    m_axi_awid    = '0;
    m_axi_awaddr  = '0;
    m_axi_awlen   = '0;
    m_axi_awsize  = '0;
    m_axi_awburst = '0;
    m_axi_wvalid  = 0;
    m_axi_wdata   = '0;
    m_axi_wstrb   = '0;
    m_axi_wlast   = 0;
    m_axi_arvalid = 0;
    m_axi_arid    = '0;
    m_axi_araddr  = '0;
    m_axi_arlen   = '0;
    m_axi_arsize  = '0;
    m_axi_arburst = '0;
    m_axi_rready  = 0;
    m_axi_bready  = 0;
    for (int i = 0; i < WINDOW_BEATS; i++) shadow[i] = '0;
    clear_expected();
  end

  function automatic void report_error(input string message);
    errors++;
    $display("FAIL %m: %s at %0t", message, $time);
  endfunction

  function automatic int shadow_index(input logic [63:0] addr);
    return int'((addr - WINDOW_BASE) >> 6);
  endfunction

  function automatic bit in_window(input logic [63:0] addr);
    return addr >= WINDOW_BASE && addr < WINDOW_BASE + 64'(WINDOW_BEATS) * 64;
  endfunction

  function automatic logic [511:0] random_beat();
    logic [511:0] value;
    for (int k = 0; k < 16; k++) value[32*k+:32] = $urandom;
    return value;
  endfunction

  function automatic void clear_expected();
    /* verilator unroll_disable */
    for (int id = 0; id < IDS; id++) begin
      rd_head[id]  = 0;
      rd_count[id] = 0;
      rd_beat[id]  = 0;
      b_head[id]   = 0;
      b_count[id]  = 0;
    end
    rd_pending = 0;
    b_pending  = 0;
    current_id = -1;
  endfunction

  // A random burst of 1 to max_beats beats inside one 4 KB page of the window.
  task automatic random_burst(input int first_page, input int pages, input int max_beats,
                              output logic [63:0] addr, output logic [7:0] len);
    int beats;
    beats = $urandom_range(max_beats, 1);
    len = 8'(beats - 1);
    addr = WINDOW_BASE + 64'($urandom_range(first_page + pages - 1, first_page)) * 4096 +
        64'($urandom_range(PAGE_BEATS - beats, 0)) * 64;
  endtask

  // REQUEST QUEUES
  // Tasks only queue requests. One driver per channel puts them on the bus, changing outputs on the
  // falling edge with blocking assignments, so nothing depends on the order of nonblocking commits.
  localparam int QUEUE = 256;

  logic [ID_WIDTH-1:0] ar_q_id[QUEUE];
  logic [63:0] ar_q_addr[QUEUE];
  logic [7:0] ar_q_len[QUEUE];
  logic [ID_WIDTH-1:0] aw_q_id[QUEUE];
  logic [63:0] aw_q_addr[QUEUE];
  logic [7:0] aw_q_len[QUEUE];
  logic [511:0] w_q_data[QUEUE];
  logic [63:0] w_q_strb[QUEUE];
  bit w_q_last[QUEUE];
  int ar_q_head = 0;
  int ar_q_count = 0;
  int aw_q_head = 0;
  int aw_q_count = 0;
  int w_q_head = 0;
  int w_q_count = 0;
  int valid_gap_pct = 0;
  bit out_of_reset = 0;

  always @(posedge clk) out_of_reset <= rst_n;

  function automatic void clear_queues();
    ar_q_count = 0;
    aw_q_count = 0;
    w_q_count  = 0;
  endfunction

  function automatic void queue_read(input logic [ID_WIDTH-1:0] id, input logic [63:0] addr,
                                     input logic [7:0] len, input logic [1:0] expect_resp);
    int slot;
    slot                = (rd_head[id] + rd_count[id]) % DEPTH;
    rd_addr_q[id][slot] = addr;
    rd_len_q[id][slot]  = len;
    rd_resp_q[id][slot] = expect_resp;
    rd_seq_q[id][slot]  = rd_sequence;
    rd_sequence++;
    rd_count[id]++;
    rd_pending++;
    slot            = (ar_q_head + ar_q_count) % QUEUE;
    ar_q_id[slot]   = id;
    ar_q_addr[slot] = addr;
    ar_q_len[slot]  = len;
    ar_q_count++;
  endfunction

  // The shadow takes the data when it is queued, so reads of the same beats must wait for the response.
  // A bad_last burst drops WLAST from its final beat.
  function automatic void queue_write(input logic [ID_WIDTH-1:0] id, input logic [63:0] addr,
                                      input logic [7:0] len, input logic [1:0] expect_resp,
                                      input bit bad_last);
    int slot;
    logic [63:0] beat_addr;
    logic [511:0] data;
    logic [63:0] strb;
    slot = (b_head[id] + b_count[id]) % DEPTH;
    b_resp_q[id][slot] = expect_resp;
    b_count[id]++;
    b_pending++;
    slot            = (aw_q_head + aw_q_count) % QUEUE;
    aw_q_id[slot]   = id;
    aw_q_addr[slot] = addr;
    aw_q_len[slot]  = len;
    aw_q_count++;

    for (int beat = 0; beat <= int'(len); beat++) begin
      data      = random_beat();
      strb      = ($urandom_range(3, 0) == 0) ? {$urandom, $urandom} : {64{1'b1}};
      beat_addr = addr + 64'(beat) * 64;
      if (expect_resp == RESP_OKAY && in_window(beat_addr)) begin
        /* verilator unroll_disable */
        for (int b = 0; b < 64; b++) begin
          if (strb[b]) shadow[shadow_index(beat_addr)][8*b+:8] = data[8*b+:8];
        end
      end
      slot           = (w_q_head + w_q_count) % QUEUE;
      w_q_data[slot] = data;
      w_q_strb[slot] = strb;
      w_q_last[slot] = (beat == int'(len)) && !bad_last;
      w_q_count++;
    end
  endfunction

  // Task bodies are copied into every call site, so callers hand their request to one process.
  bit request = 0;
  bit request_write;
  bit request_bad_last;
  logic [ID_WIDTH-1:0] request_id;
  logic [63:0] request_addr;
  logic [7:0] request_len;
  logic [1:0] request_resp;

  initial begin
    forever begin
      wait (request);
      if (request_write)
        queue_write(request_id, request_addr, request_len, request_resp, request_bad_last);
      else queue_read(request_id, request_addr, request_len, request_resp);
      request = 0;
    end
  end

  task automatic post(input bit is_write, input logic [ID_WIDTH-1:0] id, input logic [63:0] addr,
                      input logic [7:0] len, input logic [1:0] expect_resp, input bit bad_last);
    request_write    = is_write;
    request_id       = id;
    request_addr     = addr;
    request_len      = len;
    request_resp     = expect_resp;
    request_bad_last = bad_last;
    request          = 1;
    wait (!request);
  endtask

  task automatic read_burst(input logic [ID_WIDTH-1:0] id, input logic [63:0] addr,
                            input logic [7:0] len, input logic [1:0] expect_resp);
    wait (!request && rd_count[id] < DEPTH && ar_q_count < QUEUE && rst_n && out_of_reset);
    post(0, id, addr, len, expect_resp, 0);
  endtask

  task automatic write_burst(input logic [ID_WIDTH-1:0] id, input logic [63:0] addr,
                             input logic [7:0] len, input logic [1:0] expect_resp,
                             input bit bad_last);
    wait (!request && b_count[id] < DEPTH && aw_q_count < QUEUE && w_q_count <= QUEUE - 16 && rst_n &&
          out_of_reset);
    post(1, id, addr, len, expect_resp, bad_last);
  endtask

  task automatic wait_sent();
    while (ar_q_count > 0 || aw_q_count > 0 || w_q_count > 0 || m_axi_arvalid || m_axi_awvalid || m_axi_wvalid)
      @(negedge clk);
  endtask

  // CHANNEL DRIVERS
  task automatic gap();
    while ($urandom_range(99, 0) < valid_gap_pct) @(negedge clk);
  endtask

  initial begin
    realtime drive_time;
    drive_time = -1.0;
    forever begin
      wait (ar_q_count > 0 && rst_n && out_of_reset);
      if ($realtime != drive_time) @(negedge clk);
      gap();
      if (ar_q_count > 0 && rst_n) begin
        m_axi_arvalid = 1;
        m_axi_arid    = ar_q_id[ar_q_head];
        m_axi_araddr  = 48'(ar_q_addr[ar_q_head]);
        m_axi_arlen   = ar_q_len[ar_q_head];
        m_axi_arsize  = 3'd6;
        m_axi_arburst = 2'b01;
        ar_q_head     = (ar_q_head + 1) % QUEUE;
        ar_q_count--;
        do @(posedge clk); while (!m_axi_arready && rst_n);
        @(negedge clk);
        m_axi_arvalid = 0;
      end
      drive_time = $realtime;
    end
  end

  initial begin
    realtime drive_time;
    drive_time = -1.0;
    forever begin
      wait (aw_q_count > 0 && rst_n && out_of_reset);
      if ($realtime != drive_time) @(negedge clk);
      gap();
      if (aw_q_count > 0 && rst_n) begin
        m_axi_awvalid = 1;
        m_axi_awid    = aw_q_id[aw_q_head];
        m_axi_awaddr  = 48'(aw_q_addr[aw_q_head]);
        m_axi_awlen   = aw_q_len[aw_q_head];
        m_axi_awsize  = 3'd6;
        m_axi_awburst = 2'b01;
        aw_q_head     = (aw_q_head + 1) % QUEUE;
        aw_q_count--;
        do @(posedge clk); while (!m_axi_awready && rst_n);
        @(negedge clk);
        m_axi_awvalid = 0;
      end
      drive_time = $realtime;
    end
  end

  initial begin
    realtime drive_time;
    drive_time = -1.0;
    forever begin
      wait (w_q_count > 0 && rst_n && out_of_reset);
      if ($realtime != drive_time) @(negedge clk);
      gap();
      if (w_q_count > 0 && rst_n) begin
        m_axi_wvalid = 1;
        m_axi_wdata  = w_q_data[w_q_head];
        m_axi_wstrb  = w_q_strb[w_q_head];
        m_axi_wlast  = w_q_last[w_q_head];
        w_q_head     = (w_q_head + 1) % QUEUE;
        w_q_count--;
        do @(posedge clk); while (!m_axi_wready && rst_n);
        @(negedge clk);
        m_axi_wvalid = 0;
        m_axi_wlast  = 0;
      end
      drive_time = $realtime;
    end
  end

  task automatic wait_quiet(input int max_cycles);
    int cycles = 0;
    wait_sent();
    while ((rd_pending > 0 || b_pending > 0) && cycles < max_cycles) begin
      @(posedge clk);
      cycles++;
    end
    if (rd_pending > 0 || b_pending > 0)
      report_error($sformatf("%0d reads and %0d writes still open", rd_pending, b_pending));
  endtask

  // RESPONSE CHECKS
  function automatic void check_read_beat();
    int id;
    int slot;
    logic [63:0] addr;
    id = int'(m_axi_rid);
    if (rd_count[id] == 0) begin
      report_error($sformatf("read data for id %0d with no open burst", id));
      return;
    end
    if (!allow_interleave && current_id >= 0 && current_id != id)
      report_error($sformatf("read data for id %0d inside the burst of id %0d", id, current_id));
    if (current_id >= 0 && current_id != id) interleaved++;
    current_id = id;

    slot = rd_head[id];
    addr = rd_addr_q[id][slot] + 64'(rd_beat[id]) * 64;
    if (m_axi_rresp !== rd_resp_q[id][slot])
      report_error($sformatf(
                   "read id %0d at 0x%0h answered %0d, expected %0d",
                   id,
                   addr,
                   m_axi_rresp,
                   rd_resp_q[id][slot]
                   ));
    else if (rd_resp_q[id][slot] == RESP_OKAY && in_window(
            addr
        ) && m_axi_rdata !== shadow[shadow_index(
            addr
        )])
      report_error($sformatf(
                   "read id %0d at 0x%0h returned %h, expected %h",
                   id,
                   addr,
                   m_axi_rdata,
                   shadow[shadow_index(
                       addr
                   )]
                   ));
    if (m_axi_rlast !== (rd_beat[id] == int'(rd_len_q[id][slot])))
      report_error($sformatf("read id %0d beat %0d has RLAST %b", id, rd_beat[id], m_axi_rlast));

    if (rd_beat[id] == int'(rd_len_q[id][slot])) begin
      if (rd_seq_q[id][slot] < completed_max) reordered++;
      if (rd_seq_q[id][slot] > completed_max) completed_max = rd_seq_q[id][slot];
      rd_beat[id] = 0;
      rd_head[id] = (rd_head[id] + 1) % DEPTH;
      rd_count[id]--;
      rd_pending--;
      rd_done++;
      current_id = -1;
    end else begin
      rd_beat[id]++;
    end
  endfunction

  function automatic void check_write_response();
    int id;
    id = int'(m_axi_bid);
    if (b_count[id] == 0) begin
      report_error($sformatf("write response for id %0d with no open burst", id));
      return;
    end
    if (m_axi_bresp !== b_resp_q[id][b_head[id]])
      report_error(
          $sformatf(
          "write id %0d answered %0d, expected %0d", id, m_axi_bresp, b_resp_q[id][b_head[id]]));
    b_head[id] = (b_head[id] + 1) % DEPTH;
    b_count[id]--;
    b_pending--;
    wr_done++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_expected();
      clear_queues();
      m_axi_rready <= 0;
      m_axi_bready <= 0;
    end else begin
      if (m_axi_rvalid && m_axi_rready) check_read_beat();
      if (m_axi_bvalid && m_axi_bready) check_write_response();
      m_axi_rready <= $urandom_range(99, 0) < rready_pct;
      m_axi_bready <= $urandom_range(99, 0) < bready_pct;
    end
  end

endmodule

module tb_bfm_selftest_regs (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [15:0] s_axil_awaddr,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    input  logic [15:0] s_axil_araddr,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp
);

  localparam int REGS = 16;
  localparam int ID_REG = 0;
  localparam int COUNTDOWN_REG = 15;
  localparam logic [31:0] ID_VALUE = 32'h4c4d_4601;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic [31:0] regs[REGS];
  bit aw_have;
  bit w_have;
  bit b_wait;
  bit ar_have;
  logic [15:0] aw_addr;
  logic [15:0] ar_addr;
  logic [31:0] w_data;
  logic [3:0] w_strb;
  int b_delay;
  int r_delay;
  int ready_pct = 60;

  function automatic bit mapped(input logic [15:0] addr);
    return addr < REGS * 4 && addr[1:0] == 2'b00;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < REGS; i++) regs[i] = '0;
      regs[ID_REG] = ID_VALUE;
      aw_have = 0;
      w_have = 0;
      b_wait = 0;
      ar_have = 0;
      s_axil_awready <= 0;
      s_axil_wready  <= 0;
      s_axil_bvalid  <= 0;
      s_axil_bresp   <= RESP_OKAY;
      s_axil_arready <= 0;
      s_axil_rvalid  <= 0;
      s_axil_rdata   <= '0;
      s_axil_rresp   <= RESP_OKAY;
    end else begin
      if (regs[COUNTDOWN_REG] != 0) regs[COUNTDOWN_REG]--;

      // write side
      if (s_axil_awvalid && s_axil_awready) begin
        aw_have = 1;
        aw_addr = s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_have = 1;
        w_data = s_axil_wdata;
        w_strb = s_axil_wstrb;
      end
      if (s_axil_bvalid && s_axil_bready) begin
        s_axil_bvalid <= 0;
        aw_have = 0;
        w_have  = 0;
        b_wait  = 0;
      end else if (aw_have && w_have && !b_wait) begin
        b_wait  = 1;
        b_delay = $urandom_range(3, 0);
        if (mapped(aw_addr) && aw_addr / 4 != ID_REG) begin
          for (int b = 0; b < 4; b++) if (w_strb[b]) regs[aw_addr/4][8*b+:8] = w_data[8*b+:8];
          s_axil_bresp <= RESP_OKAY;
        end else begin
          s_axil_bresp <= RESP_SLVERR;
        end
      end else if (b_wait && !s_axil_bvalid) begin
        if (b_delay == 0) s_axil_bvalid <= 1;
        else b_delay--;
      end

      // read side
      if (s_axil_arvalid && s_axil_arready) begin
        ar_have = 1;
        ar_addr = s_axil_araddr;
        r_delay = $urandom_range(3, 0);
      end
      if (s_axil_rvalid && s_axil_rready) begin
        s_axil_rvalid <= 0;
        ar_have = 0;
      end else if (ar_have && !s_axil_rvalid) begin
        if (r_delay == 0) begin
          s_axil_rvalid <= 1;
          s_axil_rdata  <= mapped(ar_addr) ? regs[ar_addr/4] : 32'hbad0_bad0;
          s_axil_rresp  <= mapped(ar_addr) ? RESP_OKAY : RESP_SLVERR;
        end else begin
          r_delay--;
        end
      end

      s_axil_awready <= !aw_have && $urandom_range(99, 0) < ready_pct;
      s_axil_wready  <= !w_have && $urandom_range(99, 0) < ready_pct;
      s_axil_arready <= !ar_have && $urandom_range(99, 0) < ready_pct;
    end
  end

endmodule

module tb_bfm_selftest;

  localparam logic [63:0] MEM_BASE = 64'h0000_4000_0000;
  localparam longint MEM_BYTES = 64'd1048576;
  localparam logic [63:0] KEY_BASE = 64'h0001_0000_0000;
  localparam longint KEY_BYTES = 64'd262144;
  localparam int WINDOW_BEATS = 1024;
  localparam int WINDOW_PAGES = WINDOW_BEATS / 64;
  localparam logic [63:0] IMAGE_ADDR = MEM_BASE + 64'h8000;
  localparam logic [63:0] ERROR_END = MEM_BASE + 64'h7fff;
  localparam int IMAGE_WORDS = 1024;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;
  localparam int WATCHDOG_CYCLES = 1000000;

  logic clk = 0;
  logic rst_n = 1;
  int cycle = 0;
  int failures = 0;
  string casedir = ".";

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DATA MEMORY AND ITS MASTER
  logic         mem_awvalid;
  logic         mem_awready;
  logic [  5:0] mem_awid;
  logic [ 47:0] mem_awaddr;
  logic [  7:0] mem_awlen;
  logic [  2:0] mem_awsize;
  logic [  1:0] mem_awburst;
  logic         mem_wvalid;
  logic         mem_wready;
  logic [511:0] mem_wdata;
  logic [ 63:0] mem_wstrb;
  logic         mem_wlast;
  logic         mem_bvalid;
  logic         mem_bready;
  logic [  5:0] mem_bid;
  logic [  1:0] mem_bresp;
  logic         mem_arvalid;
  logic         mem_arready;
  logic [  5:0] mem_arid;
  logic [ 47:0] mem_araddr;
  logic [  7:0] mem_arlen;
  logic [  2:0] mem_arsize;
  logic [  1:0] mem_arburst;
  logic         mem_rvalid;
  logic         mem_rready;
  logic [  5:0] mem_rid;
  logic [511:0] mem_rdata;
  logic [  1:0] mem_rresp;
  logic         mem_rlast;

  lmf_axi_mem_model #(
      .BASE_ADDR   (MEM_BASE),
      .MEM_BYTES   (MEM_BYTES),
      .NAME        ("mem"),
      .SEED        (11),
      .EXPECT_CACHE(3),
      .EXPECT_PROT (0)
  ) mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awvalid(mem_awvalid),
      .s_axi_awready(mem_awready),
      .s_axi_awid   (mem_awid),
      .s_axi_awaddr (mem_awaddr),
      .s_axi_awlen  (mem_awlen),
      .s_axi_awsize (mem_awsize),
      .s_axi_awburst(mem_awburst),
      .s_axi_awcache(4'd3),
      .s_axi_awprot (3'd0),
      .s_axi_wvalid (mem_wvalid),
      .s_axi_wready (mem_wready),
      .s_axi_wdata  (mem_wdata),
      .s_axi_wstrb  (mem_wstrb),
      .s_axi_wlast  (mem_wlast),
      .s_axi_bvalid (mem_bvalid),
      .s_axi_bready (mem_bready),
      .s_axi_bid    (mem_bid),
      .s_axi_bresp  (mem_bresp),
      .s_axi_arvalid(mem_arvalid),
      .s_axi_arready(mem_arready),
      .s_axi_arid   (mem_arid),
      .s_axi_araddr (mem_araddr),
      .s_axi_arlen  (mem_arlen),
      .s_axi_arsize (mem_arsize),
      .s_axi_arburst(mem_arburst),
      .s_axi_arcache(4'd3),
      .s_axi_arprot (3'd0),
      .s_axi_rvalid (mem_rvalid),
      .s_axi_rready (mem_rready),
      .s_axi_rid    (mem_rid),
      .s_axi_rdata  (mem_rdata),
      .s_axi_rresp  (mem_rresp),
      .s_axi_rlast  (mem_rlast)
  );

  tb_bfm_selftest_master #(
      .WINDOW_BASE (MEM_BASE),
      .WINDOW_BEATS(WINDOW_BEATS)
  ) master (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awvalid(mem_awvalid),
      .m_axi_awready(mem_awready),
      .m_axi_awid   (mem_awid),
      .m_axi_awaddr (mem_awaddr),
      .m_axi_awlen  (mem_awlen),
      .m_axi_awsize (mem_awsize),
      .m_axi_awburst(mem_awburst),
      .m_axi_wvalid (mem_wvalid),
      .m_axi_wready (mem_wready),
      .m_axi_wdata  (mem_wdata),
      .m_axi_wstrb  (mem_wstrb),
      .m_axi_wlast  (mem_wlast),
      .m_axi_bvalid (mem_bvalid),
      .m_axi_bready (mem_bready),
      .m_axi_bid    (mem_bid),
      .m_axi_bresp  (mem_bresp),
      .m_axi_arvalid(mem_arvalid),
      .m_axi_arready(mem_arready),
      .m_axi_arid   (mem_arid),
      .m_axi_araddr (mem_araddr),
      .m_axi_arlen  (mem_arlen),
      .m_axi_arsize (mem_arsize),
      .m_axi_arburst(mem_arburst),
      .m_axi_rvalid (mem_rvalid),
      .m_axi_rready (mem_rready),
      .m_axi_rid    (mem_rid),
      .m_axi_rdata  (mem_rdata),
      .m_axi_rresp  (mem_rresp),
      .m_axi_rlast  (mem_rlast)
  );

  // KEY STORE AND ITS MASTER
  logic         key_arvalid;
  logic         key_arready;
  logic [  5:0] key_arid;
  logic [ 47:0] key_araddr;
  logic [  7:0] key_arlen;
  logic [  2:0] key_arsize;
  logic [  1:0] key_arburst;
  logic         key_rvalid;
  logic         key_rready;
  logic [  5:0] key_rid;
  logic [511:0] key_rdata;
  logic [  1:0] key_rresp;
  logic         key_rlast;
  logic         key_awvalid;
  logic [  5:0] key_awid;
  logic [ 47:0] key_awaddr;
  logic [  7:0] key_awlen;
  logic [  2:0] key_awsize;
  logic [  1:0] key_awburst;
  logic         key_wvalid;
  logic [511:0] key_wdata;
  logic [ 63:0] key_wstrb;
  logic         key_wlast;
  logic         key_bready;

  lmf_axi_key_model #(
      .BASE_ADDR (KEY_BASE),
      .MEM_BYTES (KEY_BYTES),
      .NAME      ("key"),
      .SEED      (12),
      .FULL_BEATS(1)
  ) key (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_arvalid(key_arvalid),
      .s_axi_arready(key_arready),
      .s_axi_arid   (key_arid),
      .s_axi_araddr (key_araddr),
      .s_axi_arlen  (key_arlen),
      .s_axi_arsize (key_arsize),
      .s_axi_arburst(key_arburst),
      .s_axi_arcache(4'd3),
      .s_axi_arprot (3'd0),
      .s_axi_rvalid (key_rvalid),
      .s_axi_rready (key_rready),
      .s_axi_rid    (key_rid),
      .s_axi_rdata  (key_rdata),
      .s_axi_rresp  (key_rresp),
      .s_axi_rlast  (key_rlast)
  );

  tb_bfm_selftest_master #(
      .WINDOW_BASE (KEY_BASE),
      .WINDOW_BEATS(WINDOW_BEATS)
  ) key_master (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awvalid(key_awvalid),
      .m_axi_awready(1'b0),
      .m_axi_awid   (key_awid),
      .m_axi_awaddr (key_awaddr),
      .m_axi_awlen  (key_awlen),
      .m_axi_awsize (key_awsize),
      .m_axi_awburst(key_awburst),
      .m_axi_wvalid (key_wvalid),
      .m_axi_wready (1'b0),
      .m_axi_wdata  (key_wdata),
      .m_axi_wstrb  (key_wstrb),
      .m_axi_wlast  (key_wlast),
      .m_axi_bvalid (1'b0),
      .m_axi_bready (key_bready),
      .m_axi_bid    (6'd0),
      .m_axi_bresp  (2'd0),
      .m_axi_arvalid(key_arvalid),
      .m_axi_arready(key_arready),
      .m_axi_arid   (key_arid),
      .m_axi_araddr (key_araddr),
      .m_axi_arlen  (key_arlen),
      .m_axi_arsize (key_arsize),
      .m_axi_arburst(key_arburst),
      .m_axi_rvalid (key_rvalid),
      .m_axi_rready (key_rready),
      .m_axi_rid    (key_rid),
      .m_axi_rdata  (key_rdata),
      .m_axi_rresp  (key_rresp),
      .m_axi_rlast  (key_rlast)
  );

  // HOST AND REGISTER SLAVE
  logic        axil_awvalid;
  logic        axil_awready;
  logic [15:0] axil_awaddr;
  logic [ 2:0] axil_awprot;
  logic        axil_wvalid;
  logic        axil_wready;
  logic [31:0] axil_wdata;
  logic [ 3:0] axil_wstrb;
  logic        axil_bvalid;
  logic        axil_bready;
  logic [ 1:0] axil_bresp;
  logic        axil_arvalid;
  logic        axil_arready;
  logic [15:0] axil_araddr;
  logic [ 2:0] axil_arprot;
  logic        axil_rvalid;
  logic        axil_rready;
  logic [31:0] axil_rdata;
  logic [ 1:0] axil_rresp;

  lmf_axil_host_bfm host (
      .clk           (clk),
      .rst_n         (rst_n),
      .m_axil_awvalid(axil_awvalid),
      .m_axil_awready(axil_awready),
      .m_axil_awaddr (axil_awaddr),
      .m_axil_awprot (axil_awprot),
      .m_axil_wvalid (axil_wvalid),
      .m_axil_wready (axil_wready),
      .m_axil_wdata  (axil_wdata),
      .m_axil_wstrb  (axil_wstrb),
      .m_axil_bvalid (axil_bvalid),
      .m_axil_bready (axil_bready),
      .m_axil_bresp  (axil_bresp),
      .m_axil_arvalid(axil_arvalid),
      .m_axil_arready(axil_arready),
      .m_axil_araddr (axil_araddr),
      .m_axil_arprot (axil_arprot),
      .m_axil_rvalid (axil_rvalid),
      .m_axil_rready (axil_rready),
      .m_axil_rdata  (axil_rdata),
      .m_axil_rresp  (axil_rresp)
  );

  tb_bfm_selftest_regs regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(axil_awvalid),
      .s_axil_awready(axil_awready),
      .s_axil_awaddr (axil_awaddr),
      .s_axil_wvalid (axil_wvalid),
      .s_axil_wready (axil_wready),
      .s_axil_wdata  (axil_wdata),
      .s_axil_wstrb  (axil_wstrb),
      .s_axil_bvalid (axil_bvalid),
      .s_axil_bready (axil_bready),
      .s_axil_bresp  (axil_bresp),
      .s_axil_arvalid(axil_arvalid),
      .s_axil_arready(axil_arready),
      .s_axil_araddr (axil_araddr),
      .s_axil_rvalid (axil_rvalid),
      .s_axil_rready (axil_rready),
      .s_axil_rdata  (axil_rdata),
      .s_axil_rresp  (axil_rresp)
  );

  // HELPERS
  function automatic void check(input bit condition, input string message);
    if (!condition) begin
      failures++;
      $display("FAIL tb_bfm_selftest: %s at %0t", message, $time);
    end
  endfunction

  // Reset changes on the falling edge, and the task returns on the first rising edge that sees it high.
  task automatic reset_cycles(input int cycles);
    @(negedge clk);
    rst_n = 0;
    repeat (cycles) @(negedge clk);
    rst_n = 1;
    @(posedge clk);
  endtask

  task automatic random_reads(input int bursts, input int first_page, input int pages,
                              input int ids);
    logic [63:0] addr;
    logic [ 7:0] len;
    for (int n = 0; n < bursts; n++) begin
      master.random_burst(first_page, pages, 16, addr, len);
      master.read_burst(6'($urandom_range(ids - 1, 0)), addr, len, OKAY);
    end
  endtask

  task automatic random_writes(input int bursts, input int first_page, input int pages,
                               input int ids);
    logic [63:0] addr;
    logic [ 7:0] len;
    for (int n = 0; n < bursts; n++) begin
      master.random_burst(first_page, pages, 16, addr, len);
      master.write_burst(6'($urandom_range(ids - 1, 0)), addr, len, OKAY, 0);
    end
  endtask

  // HOST AGAINST THE REGISTER SLAVE
  task automatic test_host();
    logic [31:0] value;
    logic [ 1:0] resp;
    int          errors_before;

    host.read_expect(16'h0000, 32'h4c4d_4601);
    for (int r = 1; r < 15; r++) host.write(16'(4 * r), 32'h1111_1111 * r);
    for (int r = 1; r < 15; r++) host.read_expect(16'(4 * r), 32'h1111_1111 * r);

    host.write_strb_resp(16'h0008, 32'haabb_ccdd, 4'b0101, resp);
    check(resp == OKAY, "strobed write answered");
    host.read_expect(16'h0008, 32'h22bb_22dd);
    host.read(16'h0004, value);
    check(value == 32'h1111_1111, "plain read");

    host.write_expect_resp(16'h0000, 32'h0, SLVERR);
    host.write_expect_resp(16'h0100, 32'h0, SLVERR);
    host.read_expect_resp(16'h0200, SLVERR);
    host.read_expect(16'h0000, 32'h4c4d_4601);

    host.write(16'h003c, 32'd40);
    host.poll(16'h003c, 32'hffff_ffff, 32'h0, 100, value);
    check(value == 0, "poll saw the countdown reach zero");

    // two callers at once
    fork
      for (int n = 0; n < 8; n++) host.write(16'h0010, 32'h100 + n);
      for (int n = 0; n < 8; n++) host.write(16'h0014, 32'h200 + n);
    join
    host.read_expect(16'h0010, 32'h107);
    host.read_expect(16'h0014, 32'h207);

    // checks that must report
    errors_before = host.errors;
    host.fatal    = 0;
    host.read_expect(16'h0004, 32'h0);
    host.write(16'h0300, 32'h0);
    host.fatal = 1;
    check(host.errors == errors_before + 2, "host counts a wrong value and an error response");
    host.errors = errors_before;

    host.max_delay = 3;
    for (int r = 1; r < 15; r++) host.write(16'(4 * r), $urandom);
    host.max_delay = 0;
    check(host.writes > 40 && host.reads > 20, "host transfer counts");
  endtask

  // HEX IMAGE FROM THE MODEL
  logic [31:0] image_words[IMAGE_WORDS];

  task automatic test_image();
    logic [ 31:0] word;
    logic [511:0] beat;
    mem.load_hex({casedir, "/image.hex"});
    $readmemh({casedir, "/words.hex"}, image_words);
    for (int i = 0; i < IMAGE_WORDS; i++) begin
      mem.read_word(IMAGE_ADDR + 64'(4 * i), word);
      if (word !== image_words[i]) begin
        check(0, $sformatf("image word %0d is %h, expected %h", i, word, image_words[i]));
        break;
      end
    end
    for (int b = 0; b < IMAGE_WORDS / 16; b++) begin
      for (int k = 0; k < 16; k++) beat[32*k+:32] = image_words[16*b+k];
      master.shadow[master.shadow_index(IMAGE_ADDR+64'(64*b))] = beat;
    end
    for (int b = 0; b < IMAGE_WORDS / 16; b += 16)
      master.read_burst(6'(b / 16), IMAGE_ADDR + 64'(64 * b), 15, OKAY);
    master.wait_quiet(2000);
  endtask

  // BACKDOOR AND DUMP
  logic [511:0] dumped[64];

  task automatic test_backdoor();
    logic [31:0] word;
    mem.write_word(MEM_BASE + 64'h20c, 32'hcafe_f00d);
    mem.read_word(MEM_BASE + 64'h20c, word);
    check(word == 32'hcafe_f00d, "backdoor word");
    master.shadow[8][8*12+:32] = 32'hcafe_f00d;
    master.read_burst(6'd3, MEM_BASE + 64'h200, 0, OKAY);
    master.wait_quiet(1000);
  endtask

  task automatic test_dump();
    mem.dump_hex({casedir, "/dump.hex"}, MEM_BASE + 64'h1000, 64 * 64);
    $readmemh({casedir, "/dump.hex"}, dumped);
    for (int b = 0; b < 64; b++)
      if (dumped[b] !== master.shadow[64+b]) begin
        check(0, $sformatf("dumped beat %0d differs", b));
        break;
      end
  endtask

  // ERROR RESPONSES
  task automatic test_errors();
    int errors_before;
    errors_before = mem.error_bursts;

    mem.inject_range_error(0, MEM_BASE + 64'h3000, MEM_BASE + 64'h3fff, SLVERR, 1, 1);
    master.read_burst(6'd1, MEM_BASE + 64'h3000, 3, SLVERR);
    master.read_burst(6'd1, MEM_BASE + 64'h2fc0, 0, OKAY);
    master.read_burst(6'd2, MEM_BASE + 64'h3fc0, 0, SLVERR);
    master.write_burst(6'd4, MEM_BASE + 64'h3400, 7, SLVERR, 0);
    master.wait_quiet(2000);
    mem.clear_errors();
    master.read_burst(6'd4, MEM_BASE + 64'h3400, 7, OKAY);
    master.wait_sent();

    mem.inject_read_error(3, DECERR);
    master.read_burst(6'd5, MEM_BASE + 64'h4000, 0, OKAY);
    master.read_burst(6'd6, MEM_BASE + 64'h4040, 0, OKAY);
    master.read_burst(6'd7, MEM_BASE + 64'h4080, 1, DECERR);
    master.read_burst(6'd8, MEM_BASE + 64'h4100, 0, OKAY);

    mem.inject_write_error(2, SLVERR);
    master.write_burst(6'd9, MEM_BASE + 64'h5000, 0, OKAY, 0);
    master.write_burst(6'd9, MEM_BASE + 64'h5040, 3, SLVERR, 0);
    master.write_burst(6'd9, MEM_BASE + 64'h5100, 0, OKAY, 0);
    master.wait_quiet(2000);
    master.read_burst(6'd10, MEM_BASE + 64'h5000, 15, OKAY);

    master.read_burst(6'd11, MEM_BASE + 64'(MEM_BYTES), 0, DECERR);
    master.write_burst(6'd11, MEM_BASE - 64'h400, 3, DECERR, 0);
    master.wait_quiet(2000);
    check(mem.error_bursts == errors_before + 7, $sformatf(
          "%0d error bursts", mem.error_bursts - errors_before));
  endtask

  // PROTOCOL CHECKER
  task automatic test_protocol_checks();
    int errors_before;
    errors_before = mem.protocol_errors;
    mem.set_protocol_fatal(0);
    master.read_burst(6'd12, MEM_BASE + 64'h6f80, 3, OKAY);
    master.write_burst(6'd13, MEM_BASE + 64'h7000, 2, OKAY, 1);
    master.wait_quiet(2000);
    check(mem.protocol_errors == errors_before + 2, $sformatf(
          "%0d protocol errors reported, expected 2", mem.protocol_errors - errors_before));
    mem.protocol_errors = errors_before;
    mem.set_protocol_fatal(1);
    master.read_burst(6'd13, MEM_BASE + 64'h7000, 2, OKAY);
    master.wait_quiet(2000);
  endtask

  // KEY STORE
  task automatic test_key();
    logic [511:0] beat;
    logic [ 63:0] addr;
    logic [  7:0] len;
    for (int b = 0; b < WINDOW_BEATS; b++) begin
      beat = key_master.random_beat();
      key.write_beat(KEY_BASE + 64'(64 * b), beat);
      key_master.shadow[b] = beat;
    end
    key.set_latency(1, 50);
    key.set_backpressure(70, 80);
    key_master.rready_pct = 80;
    for (int n = 0; n < 200; n++) begin
      key_master.random_burst(0, WINDOW_PAGES, 16, addr, len);
      key_master.read_burst(6'($urandom_range(63, 0)), addr, len, OKAY);
    end
    key_master.wait_sent();
    key.inject_range_error(0, KEY_BASE + 64'h800, KEY_BASE + 64'h83f, SLVERR);
    key_master.read_burst(6'd1, KEY_BASE + 64'h800, 0, SLVERR);
    key_master.read_burst(6'd1, KEY_BASE + 64'h840, 0, OKAY);
    key_master.wait_sent();
    key.clear_errors();
    key.inject_read_error(1, DECERR);
    key_master.read_burst(6'd2, KEY_BASE + 64'hc00, 2, DECERR);
    key_master.wait_quiet(20000);
    check(key_master.reordered > 0, "key store returned reads out of order");
  endtask

  // RESET UNDER TRAFFIC
  task automatic test_reset();
    int done_before;
    int aborted_before;
    aborted_before = host.aborted;
    mem.set_latency(30, 60);
    fork
      random_reads(12, 0, WINDOW_PAGES, 64);
      host.write(16'h0020, 32'h5);
      begin
        repeat (2) @(posedge clk);
        reset_cycles(3);
        check(mem.idle(), "memory model emptied by reset");
      end
    join
    check(host.aborted == aborted_before + 1, "host write cut by reset");
    master.wait_quiet(2000);

    // access in the first cycle after reset
    reset_cycles(2);
    done_before = master.rd_done;
    fork
      master.read_burst(6'd0, MEM_BASE + 64'h400, 3, OKAY);
      host.read_expect(16'h0020, 32'h0);
      begin
        @(posedge clk);
        check(mem_arvalid && axil_arvalid, "requests start in the first cycle after reset");
      end
    join
    master.wait_quiet(1000);
    check(master.rd_done == done_before + 1, "read right after reset");
    mem.set_latency(4, 4);
  endtask

  // READY HELD LOW IN RESET
  int reset_age = 0;

  always @(posedge clk) begin
    reset_age <= rst_n ? 0 : reset_age + 1;
    if (reset_age > 0 && (mem_awready || mem_wready || mem_arready || key_arready || axil_awready ||
                          axil_wready || axil_arready))
      check(0, "a ready is asserted in reset");
  end

  // MAIN SEQUENCE
  initial begin
    logic [63:0] addr;
    logic [ 7:0] len;
    logic [ 1:0] resp;
    void'($value$plusargs("casedir=%s", casedir));
    repeat (3) @(posedge clk);
    reset_cycles(5);
    check(key.memory.lat_max == 30 && host.max_delay == 2, "plusargs reach the models");

    test_host();
    test_image();
    test_backdoor();

    // writes, then reads, with backpressure and latency
    mem.set_latency(1, 40);
    mem.set_backpressure(70, 60, 70, 80, 70);
    master.rready_pct    = 75;
    master.bready_pct    = 75;
    master.valid_gap_pct = 20;
    random_writes(150, 0, WINDOW_PAGES, 64);
    master.wait_quiet(20000);
    test_dump();
    random_reads(300, 0, WINDOW_PAGES, 64);
    master.wait_quiet(20000);
    check(master.reordered > 0, "memory returned reads out of order");
    check(mem.reordered > 0, "memory counted reordered bursts");
    check(mem.max_rd_outstanding >= 8, $sformatf(
          "only %0d reads were open at once", mem.max_rd_outstanding));

    // few IDs, so that bursts of one ID must keep their order
    mem.inject_range_error(1, MEM_BASE, ERROR_END, SLVERR, 0, 1);
    for (int n = 0; n < 80; n++) begin
      master.random_burst(0, WINDOW_PAGES, 16, addr, len);
      resp = (addr <= ERROR_END) ? SLVERR : OKAY;
      master.write_burst(6'($urandom_range(2, 0)), addr, len, resp, 0);
    end
    master.wait_quiet(20000);
    mem.clear_range_error(1);
    random_reads(150, 0, WINDOW_PAGES, 3);
    master.wait_quiet(20000);

    // reads and writes together on different halves
    fork
      random_writes(80, 0, WINDOW_PAGES / 2, 64);
      random_reads(120, WINDOW_PAGES / 2, WINDOW_PAGES / 2, 64);
    join
    master.wait_quiet(20000);
    random_reads(60, 0, WINDOW_PAGES / 2, 64);
    master.wait_quiet(20000);

    // interleaved read data
    mem.set_interleave(1);
    master.allow_interleave = 1;
    random_reads(100, 0, WINDOW_PAGES, 64);
    master.wait_quiet(20000);
    check(master.interleaved > 0, "read data was interleaved");
    mem.set_interleave(0);
    master.allow_interleave = 0;
    mem.set_backpressure(100, 100, 100, 100, 100);
    master.rready_pct    = 100;
    master.bready_pct    = 100;
    master.valid_gap_pct = 0;
    mem.set_latency(4, 4);

    test_errors();
    test_protocol_checks();
    test_key();
    test_reset();

    failures += master.errors + key_master.errors + host.errors + mem.protocol_errors +
        key.memory.protocol_errors;
    $display(
        "bursts: mem %0d reads %0d writes %0d error, key %0d reads, reordered %0d/%0d, host %0d/%0d",
        master.rd_done, master.wr_done, mem.error_bursts, key_master.rd_done, master.reordered,
        key_master.reordered, host.writes, host.reads);
    if (failures == 0) $display("PASS tb_bfm_selftest in %0d cycles", cycle);
    else $display("FAIL tb_bfm_selftest: %0d errors", failures);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL tb_bfm_selftest: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
