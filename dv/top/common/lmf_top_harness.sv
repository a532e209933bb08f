`include "lmf_defs.vh"

module lmf_top_harness #(
    parameter int LANES      = 16,
    parameter int PAGES      = 256,
    parameter int MAU_EXTRA_STAGES = 0,
    parameter int MAX_CYCLES = 3000000
) ();

  localparam logic [63:0] DATA_BASE = 64'h0001_4000_0000;
  localparam longint DATA_BYTES = 64'd4194304;
  localparam logic [63:0] KEY_BASE = DATA_BASE + 64'(DATA_BYTES);
  // The full-size build holds the key tables of 65,536-point limbs.
  localparam longint KEY_BYTES = (LANES >= 256) ? 64'd67108864 : 64'd16777216;
  localparam logic [15:0] CTX_BLOCK = 16'h1000;
  localparam logic [7:0] RING_TAIL = 8'h0C;
  localparam int AW_LOG = 1024;
  localparam int FIGURES = 16;

  logic clk = 0;
  logic rst_n = 0;
  longint cycle = 0;
  int errors = 0;
  int watchdog = MAX_CYCLES;
  string casedir = ".";
  string test_name = "top";

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // HOST REGISTER PORT
  logic        s_axil_awvalid;
  logic        s_axil_awready;
  logic [15:0] s_axil_awaddr;
  logic [ 2:0] s_axil_awprot;
  logic        s_axil_wvalid;
  logic        s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [ 3:0] s_axil_wstrb;
  logic        s_axil_bvalid;
  logic        s_axil_bready;
  logic [ 1:0] s_axil_bresp;
  logic        s_axil_arvalid;
  logic        s_axil_arready;
  logic [15:0] s_axil_araddr;
  logic [ 2:0] s_axil_arprot;
  logic        s_axil_rvalid;
  logic        s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [ 1:0] s_axil_rresp;

  // The first-cycle access drives the read channel itself, because the host model starts a cycle late.
  logic        host_arvalid;
  logic [15:0] host_araddr;
  logic        host_rready;
  logic        direct = 0;
  logic        direct_arvalid = 0;
  logic [15:0] direct_araddr = '0;
  logic        direct_rready = 0;

  assign s_axil_arvalid = direct ? direct_arvalid : host_arvalid;
  assign s_axil_araddr  = direct ? direct_araddr : host_araddr;
  assign s_axil_rready  = direct ? direct_rready : host_rready;

  // DATA MASTER
  logic         m_axi_data_awvalid;
  logic         m_axi_data_awready;
  logic [  5:0] m_axi_data_awid;
  logic [ 47:0] m_axi_data_awaddr;
  logic [  7:0] m_axi_data_awlen;
  logic [  2:0] m_axi_data_awsize;
  logic [  1:0] m_axi_data_awburst;
  logic [  3:0] m_axi_data_awcache;
  logic [  2:0] m_axi_data_awprot;
  logic         m_axi_data_wvalid;
  logic         m_axi_data_wready;
  logic [511:0] m_axi_data_wdata;
  logic [ 63:0] m_axi_data_wstrb;
  logic         m_axi_data_wlast;
  logic         m_axi_data_bvalid;
  logic         m_axi_data_bready;
  logic [  5:0] m_axi_data_bid;
  logic [  1:0] m_axi_data_bresp;
  logic         m_axi_data_arvalid;
  logic         m_axi_data_arready;
  logic [  5:0] m_axi_data_arid;
  logic [ 47:0] m_axi_data_araddr;
  logic [  7:0] m_axi_data_arlen;
  logic [  2:0] m_axi_data_arsize;
  logic [  1:0] m_axi_data_arburst;
  logic [  3:0] m_axi_data_arcache;
  logic [  2:0] m_axi_data_arprot;
  logic         m_axi_data_rvalid;
  logic         m_axi_data_rready;
  logic [  5:0] m_axi_data_rid;
  logic [511:0] m_axi_data_rdata;
  logic [  1:0] m_axi_data_rresp;
  logic         m_axi_data_rlast;

  // KEY MASTER
  logic         m_axi_key_arvalid;
  logic         m_axi_key_arready;
  logic [  5:0] m_axi_key_arid;
  logic [ 47:0] m_axi_key_araddr;
  logic [  7:0] m_axi_key_arlen;
  logic [  2:0] m_axi_key_arsize;
  logic [  1:0] m_axi_key_arburst;
  logic [  3:0] m_axi_key_arcache;
  logic [  2:0] m_axi_key_arprot;
  logic         m_axi_key_rvalid;
  logic         m_axi_key_rready;
  logic [  5:0] m_axi_key_rid;
  logic [511:0] m_axi_key_rdata;
  logic [  1:0] m_axi_key_rresp;
  logic         m_axi_key_rlast;

  logic         irq;

  // DESIGN
  lmf_top #(
      .LANES(LANES),
      .PAGES(PAGES),
      .MAU_EXTRA_STAGES(MAU_EXTRA_STAGES)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awprot     (s_axil_awprot),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arprot     (s_axil_arprot),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .m_axi_data_awvalid(m_axi_data_awvalid),
      .m_axi_data_awready(m_axi_data_awready),
      .m_axi_data_awid   (m_axi_data_awid),
      .m_axi_data_awaddr (m_axi_data_awaddr),
      .m_axi_data_awlen  (m_axi_data_awlen),
      .m_axi_data_awsize (m_axi_data_awsize),
      .m_axi_data_awburst(m_axi_data_awburst),
      .m_axi_data_awcache(m_axi_data_awcache),
      .m_axi_data_awprot (m_axi_data_awprot),
      .m_axi_data_wvalid (m_axi_data_wvalid),
      .m_axi_data_wready (m_axi_data_wready),
      .m_axi_data_wdata  (m_axi_data_wdata),
      .m_axi_data_wstrb  (m_axi_data_wstrb),
      .m_axi_data_wlast  (m_axi_data_wlast),
      .m_axi_data_bvalid (m_axi_data_bvalid),
      .m_axi_data_bready (m_axi_data_bready),
      .m_axi_data_bid    (m_axi_data_bid),
      .m_axi_data_bresp  (m_axi_data_bresp),
      .m_axi_data_arvalid(m_axi_data_arvalid),
      .m_axi_data_arready(m_axi_data_arready),
      .m_axi_data_arid   (m_axi_data_arid),
      .m_axi_data_araddr (m_axi_data_araddr),
      .m_axi_data_arlen  (m_axi_data_arlen),
      .m_axi_data_arsize (m_axi_data_arsize),
      .m_axi_data_arburst(m_axi_data_arburst),
      .m_axi_data_arcache(m_axi_data_arcache),
      .m_axi_data_arprot (m_axi_data_arprot),
      .m_axi_data_rvalid (m_axi_data_rvalid),
      .m_axi_data_rready (m_axi_data_rready),
      .m_axi_data_rid    (m_axi_data_rid),
      .m_axi_data_rdata  (m_axi_data_rdata),
      .m_axi_data_rresp  (m_axi_data_rresp),
      .m_axi_data_rlast  (m_axi_data_rlast),
      .m_axi_key_arvalid (m_axi_key_arvalid),
      .m_axi_key_arready (m_axi_key_arready),
      .m_axi_key_arid    (m_axi_key_arid),
      .m_axi_key_araddr  (m_axi_key_araddr),
      .m_axi_key_arlen   (m_axi_key_arlen),
      .m_axi_key_arsize  (m_axi_key_arsize),
      .m_axi_key_arburst (m_axi_key_arburst),
      .m_axi_key_arcache (m_axi_key_arcache),
      .m_axi_key_arprot  (m_axi_key_arprot),
      .m_axi_key_rvalid  (m_axi_key_rvalid),
      .m_axi_key_rready  (m_axi_key_rready),
      .m_axi_key_rid     (m_axi_key_rid),
      .m_axi_key_rdata   (m_axi_key_rdata),
      .m_axi_key_rresp   (m_axi_key_rresp),
      .m_axi_key_rlast   (m_axi_key_rlast),
      .irq               (irq)
  );

  // BUS MODELS
  // Every model shares rst_n with the block, since an outstanding transfer does not survive a reset.
  lmf_axil_host_bfm host (
      .clk           (clk),
      .rst_n         (rst_n),
      .m_axil_awvalid(s_axil_awvalid),
      .m_axil_awready(s_axil_awready),
      .m_axil_awaddr (s_axil_awaddr),
      .m_axil_awprot (s_axil_awprot),
      .m_axil_wvalid (s_axil_wvalid),
      .m_axil_wready (s_axil_wready),
      .m_axil_wdata  (s_axil_wdata),
      .m_axil_wstrb  (s_axil_wstrb),
      .m_axil_bvalid (s_axil_bvalid),
      .m_axil_bready (s_axil_bready),
      .m_axil_bresp  (s_axil_bresp),
      .m_axil_arvalid(host_arvalid),
      .m_axil_arready(s_axil_arready && !direct),
      .m_axil_araddr (host_araddr),
      .m_axil_arprot (s_axil_arprot),
      .m_axil_rvalid (s_axil_rvalid && !direct),
      .m_axil_rready (host_rready),
      .m_axil_rdata  (s_axil_rdata),
      .m_axil_rresp  (s_axil_rresp)
  );

  lmf_axi_mem_model #(
      .BASE_ADDR   (DATA_BASE),
      .MEM_BYTES   (DATA_BYTES),
      .MAX_READS   (64),
      .MAX_WRITES  (64),
      .NAME        ("data"),
      .SEED        (11),
      .EXPECT_CACHE(3),
      .EXPECT_PROT (0),
      .FULL_BEATS  (1)
  ) data_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awvalid(m_axi_data_awvalid),
      .s_axi_awready(m_axi_data_awready),
      .s_axi_awid   (m_axi_data_awid),
      .s_axi_awaddr (m_axi_data_awaddr),
      .s_axi_awlen  (m_axi_data_awlen),
      .s_axi_awsize (m_axi_data_awsize),
      .s_axi_awburst(m_axi_data_awburst),
      .s_axi_awcache(m_axi_data_awcache),
      .s_axi_awprot (m_axi_data_awprot),
      .s_axi_wvalid (m_axi_data_wvalid),
      .s_axi_wready (m_axi_data_wready),
      .s_axi_wdata  (m_axi_data_wdata),
      .s_axi_wstrb  (m_axi_data_wstrb),
      .s_axi_wlast  (m_axi_data_wlast),
      .s_axi_bvalid (m_axi_data_bvalid),
      .s_axi_bready (m_axi_data_bready),
      .s_axi_bid    (m_axi_data_bid),
      .s_axi_bresp  (m_axi_data_bresp),
      .s_axi_arvalid(m_axi_data_arvalid),
      .s_axi_arready(m_axi_data_arready),
      .s_axi_arid   (m_axi_data_arid),
      .s_axi_araddr (m_axi_data_araddr),
      .s_axi_arlen  (m_axi_data_arlen),
      .s_axi_arsize (m_axi_data_arsize),
      .s_axi_arburst(m_axi_data_arburst),
      .s_axi_arcache(m_axi_data_arcache),
      .s_axi_arprot (m_axi_data_arprot),
      .s_axi_rvalid (m_axi_data_rvalid),
      .s_axi_rready (m_axi_data_rready),
      .s_axi_rid    (m_axi_data_rid),
      .s_axi_rdata  (m_axi_data_rdata),
      .s_axi_rresp  (m_axi_data_rresp),
      .s_axi_rlast  (m_axi_data_rlast)
  );

  lmf_axi_key_model #(
      .BASE_ADDR   (KEY_BASE),
      .MEM_BYTES   (KEY_BYTES),
      .MAX_READS   (64),
      .NAME        ("key"),
      .SEED        (23),
      .EXPECT_CACHE(3),
      .EXPECT_PROT (0),
      .FULL_BEATS  (1)
  ) key_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_arvalid(m_axi_key_arvalid),
      .s_axi_arready(m_axi_key_arready),
      .s_axi_arid   (m_axi_key_arid),
      .s_axi_araddr (m_axi_key_araddr),
      .s_axi_arlen  (m_axi_key_arlen),
      .s_axi_arsize (m_axi_key_arsize),
      .s_axi_arburst(m_axi_key_arburst),
      .s_axi_arcache(m_axi_key_arcache),
      .s_axi_arprot (m_axi_key_arprot),
      .s_axi_rvalid (m_axi_key_rvalid),
      .s_axi_rready (m_axi_key_rready),
      .s_axi_rid    (m_axi_key_rid),
      .s_axi_rdata  (m_axi_key_rdata),
      .s_axi_rresp  (m_axi_key_rresp),
      .s_axi_rlast  (m_axi_key_rlast)
  );

  // BUS MONITORS
  longint data_aw_count = 0;
  longint data_ar_count = 0;
  longint data_b_count = 0;
  longint key_ar_count = 0;
  logic [47:0] aw_log_addr[AW_LOG];
  longint aw_log_cycle[AW_LOG];
  int aw_log_next = 0;
  longint doorbell_cycle = -1;
  longint release_cycle = 0;
  longint record_cycle = -1;
  longint host_write_cycle = -1;
  longint figure[FIGURES];

  logic watch_write = 0;
  logic watch_key = 0;
  logic [63:0] watch_lo = '0;
  logic [63:0] watch_hi = '0;
  longint watch_cycle = -1;
  int watch_bursts = 0;

  logic [63:0] guard_lo = '0;
  logic [63:0] guard_hi = '0;
  int guard_hits = 0;
  logic [63:0] record_guard_lo = '0;
  logic [63:0] record_guard_hi = '0;

  logic host_aw_seen = 0;
  logic host_w_seen = 0;
  logic [15:0] host_aw_addr;

  function automatic void report(input string message);
    errors++;
    $display("FAIL %s: %s at cycle %0d", test_name, message, cycle);
  endfunction

  function automatic bit overlaps(input logic [63:0] first, input logic [7:0] len,
                                  input logic [63:0] lo, input logic [63:0] hi);
    return first < hi && first + ((64'(len) + 1) << 6) > lo;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_axi_data_arvalid && m_axi_data_arready && overlaps(
              64'(m_axi_data_araddr), m_axi_data_arlen, guard_lo, guard_hi
          ))
        guard_hits++;
      if (m_axi_data_awvalid && m_axi_data_awready) begin
        if (overlaps(64'(m_axi_data_awaddr), m_axi_data_awlen, guard_lo, guard_hi)) guard_hits++;

        // A guarded record restarts the guard count, so later bursts of the dead job are caught.
        if (64'(m_axi_data_awaddr) >= record_guard_lo && 64'(m_axi_data_awaddr) < record_guard_hi) begin
          if (data_aw_count != data_b_count)
            report($sformatf(
                   "record at 0x%0h written with %0d write bursts still open",
                   m_axi_data_awaddr,
                   data_aw_count - data_b_count
                   ));
          guard_hits = 0;
        end
        aw_log_addr[aw_log_next]  = m_axi_data_awaddr;
        aw_log_cycle[aw_log_next] = cycle;
        aw_log_next               = (aw_log_next + 1) % AW_LOG;
        data_aw_count++;
      end
      if (m_axi_data_arvalid && m_axi_data_arready) data_ar_count++;

      // WATCHED BURSTS
      if (watch_key ? m_axi_key_arvalid && m_axi_key_arready &&
          overlaps(64'(m_axi_key_araddr), m_axi_key_arlen, watch_lo, watch_hi) :
          watch_write ? m_axi_data_awvalid && m_axi_data_awready &&
          overlaps(64'(m_axi_data_awaddr), m_axi_data_awlen, watch_lo, watch_hi) :
          m_axi_data_arvalid && m_axi_data_arready &&
          overlaps(64'(m_axi_data_araddr), m_axi_data_arlen, watch_lo, watch_hi)) begin
        if (watch_cycle < 0) watch_cycle = cycle;
        watch_bursts++;
      end
      if (m_axi_data_bvalid && m_axi_data_bready) data_b_count++;
      if (m_axi_key_arvalid && m_axi_key_arready) key_ar_count++;

      // A register write takes effect once both its address and its data have been taken.
      if (s_axil_awvalid && s_axil_awready) begin
        host_aw_seen = 1;
        host_aw_addr = s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) host_w_seen = 1;
      if (host_aw_seen && host_w_seen) begin
        host_write_cycle = cycle;
        if (host_aw_addr >= CTX_BLOCK && host_aw_addr < 16'h2000 && host_aw_addr[7:0] == RING_TAIL)
          doorbell_cycle = cycle;
        host_aw_seen = 0;
        host_w_seen  = 0;
      end
    end else begin
      data_aw_count = 0;
      data_b_count  = 0;
      host_aw_seen  = 0;
      host_w_seen   = 0;
    end
  end

  // OPEN BURSTS BY ID
  // A faulted context's bursts are told apart by address, so a survivor's traffic never counts. An
  // ID can hold several bursts, which complete in issue order, so each ID keeps a ring of the
  // addresses of its open bursts.
  localparam int IDS = 64;
  localparam int ID_DEPTH = 8;
  localparam int DRAIN_RANGES = 4;
  int          open_rd_issued       [         IDS];
  int          open_rd_done         [         IDS];
  int          open_wr_issued       [         IDS];
  int          open_wr_done         [         IDS];
  int          open_key_issued      [         IDS];
  int          open_key_done        [         IDS];
  logic [47:0] open_rd_addr         [IDS][ID_DEPTH];
  logic [47:0] open_wr_addr         [IDS][ID_DEPTH];
  logic [47:0] open_key_addr        [IDS][ID_DEPTH];

  logic [63:0] drain_lo             [DRAIN_RANGES];
  logic [63:0] drain_hi             [DRAIN_RANGES];
  int          drain_ranges = 0;
  logic [63:0] drain_record_lo = '0;
  logic [63:0] drain_record_hi = '0;
  bit          drain_after = 0;
  int          drain_issued = 0;
  int          drain_late = 0;
  int          drain_peak = 0;

  function automatic bit drained_range(input logic [47:0] addr);
    for (int r = 0; r < drain_ranges; r++) begin
      if (64'(addr) >= drain_lo[r] && 64'(addr) < drain_hi[r]) return 1;
    end
    return 0;
  endfunction

  function automatic int drain_open();
    int count;
    count = 0;
    for (int id = 0; id < IDS; id++) begin
      for (int k = open_rd_done[id]; k < open_rd_issued[id]; k++)
        if (drained_range(open_rd_addr[id][k%ID_DEPTH])) count++;
      for (int k = open_wr_done[id]; k < open_wr_issued[id]; k++)
        if (drained_range(open_wr_addr[id][k%ID_DEPTH])) count++;
      for (int k = open_key_done[id]; k < open_key_issued[id]; k++)
        if (drained_range(open_key_addr[id][k%ID_DEPTH])) count++;
    end
    return count;
  endfunction

  always @(posedge clk) begin
    int open_now;
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        open_rd_issued[id]  = 0;
        open_rd_done[id]    = 0;
        open_wr_issued[id]  = 0;
        open_wr_done[id]    = 0;
        open_key_issued[id] = 0;
        open_key_done[id]   = 0;
      end
    end else begin
      // record of the faulted context
      if (m_axi_data_awvalid && m_axi_data_awready && drain_ranges > 0 &&
          64'(m_axi_data_awaddr) >= drain_record_lo && 64'(m_axi_data_awaddr) < drain_record_hi &&
          !drain_after) begin
        open_now = drain_open();
        $display(
            "drain: %0d bursts of the faulted context issued, %0d open at its record (cycle %0d)",
            drain_issued, open_now, cycle);
        if (open_now != 0)
          report($sformatf("fault record written with %0d bursts of the context open", open_now));
        drain_after = 1;
      end

      // issue
      if (m_axi_data_arvalid && m_axi_data_arready) begin
        open_rd_addr[m_axi_data_arid][open_rd_issued[m_axi_data_arid]%ID_DEPTH] =
            m_axi_data_araddr;
        open_rd_issued[m_axi_data_arid]++;
        if (drained_range(m_axi_data_araddr)) begin
          if (drain_after) drain_late++;
          else drain_issued++;
        end
      end
      if (m_axi_data_awvalid && m_axi_data_awready) begin
        open_wr_addr[m_axi_data_awid][open_wr_issued[m_axi_data_awid]%ID_DEPTH] =
            m_axi_data_awaddr;
        open_wr_issued[m_axi_data_awid]++;
        if (drained_range(m_axi_data_awaddr)) begin
          if (drain_after) drain_late++;
          else drain_issued++;
        end
      end
      if (m_axi_key_arvalid && m_axi_key_arready) begin
        open_key_addr[m_axi_key_arid][open_key_issued[m_axi_key_arid]%ID_DEPTH] = m_axi_key_araddr;
        open_key_issued[m_axi_key_arid]++;
        if (drained_range(m_axi_key_araddr)) begin
          if (drain_after) drain_late++;
          else drain_issued++;
        end
      end

      // completion
      if (m_axi_data_rvalid && m_axi_data_rready && m_axi_data_rlast)
        open_rd_done[m_axi_data_rid]++;
      if (m_axi_data_bvalid && m_axi_data_bready) open_wr_done[m_axi_data_bid]++;
      if (m_axi_key_rvalid && m_axi_key_rready && m_axi_key_rlast) open_key_done[m_axi_key_rid]++;
      for (int id = 0; id < IDS; id++)
        if (open_rd_issued[id] - open_rd_done[id] > ID_DEPTH ||
            open_wr_issued[id] - open_wr_done[id] > ID_DEPTH ||
            open_key_issued[id] - open_key_done[id] > ID_DEPTH)
          report($sformatf("more than %0d bursts open on ID %0d", ID_DEPTH, id));
      if (drain_ranges > 0 && !drain_after) begin
        open_now = drain_open();
        if (open_now > drain_peak) drain_peak = open_now;
      end
    end
  end

  // FAULT INJECTION
  // The status of a chosen micro-operation's completion is forced to ST_RESIDUE for the one cycle
  // of its pulse, a data bit is flipped on its first scratchpad write, or a poison bit is forced
  // onto one lane of the first MAU source row it reads or the first row a LOAD writes. The operation
  // is found by context, opcode and destination at issue, and then followed by its window tag.
  localparam int UNIT_MAU = 0;
  localparam int UNIT_NTT = 1;
  localparam int POISON_LANE = 3;
  localparam int ROW_W = LANES * `LMF_LANE_W;
  localparam int POISON_BIT = `LMF_SPM_P_MAU_RD0 * ROW_W + POISON_LANE * `LMF_LANE_W + 39;
  localparam int STORED_POISON_BIT = `LMF_SPM_P_DMA_WR * ROW_W + POISON_LANE * `LMF_LANE_W + 39;
  localparam int STORED_RESIDUE_BIT = `LMF_SPM_P_DMA_WR * ROW_W + POISON_LANE * `LMF_LANE_W + 32;
  localparam int FLIP_LANE = 2;
  localparam int FLIP_DATA_BIT = 5;
  localparam int MAU_FLIP_BIT = `LMF_SPM_P_MAU_WR * ROW_W + FLIP_LANE * `LMF_LANE_W + FLIP_DATA_BIT;
  localparam int NTT_FLIP_BIT = `LMF_SPM_P_NTT_WR * ROW_W + FLIP_LANE * `LMF_LANE_W + FLIP_DATA_BIT;

  int inject_unit = -1;
  int inject_ctx;
  int inject_op;
  int inject_dst;
  int inject_left = 0;
  int inject_failed = 0;
  int inject_retries = 0;
  bit inject_bound = 0;
  logic [`LMF_TAG_W-1:0] inject_tag;
  bit inject_held = 0;
  bit flip_armed = 0;
  bit flip_bound = 0;
  bit flip_held = 0;
  int flip_unit;
  int flip_port;
  bit poison_armed = 0;
  bit poison_bound = 0;
  int poison_page = -1;
  int scrub_hits = 0;
  bit poison_held = 0;
  bit poison_stored = 0;
  int poison_ctx;
  int poison_op;
  int poison_dst;

  function automatic bit uop_matches(input logic [`LMF_UOP_W-1:0] uop, input int ctx, input int op,
                                     input int dst);
    return `LMF_UOP_CTX(uop) == ctx && `LMF_UOP_OP(uop) == op && `LMF_UOP_DST(uop) == dst;
  endfunction

  task automatic force_residue(input int unit);
    if (unit == UNIT_MAU) force dut.mau_cpl_status = `LMF_ST_RESIDUE;
    else force dut.ntt_cpl_status = `LMF_ST_RESIDUE;
  endtask

  task automatic release_residue();
    release dut.mau_cpl_status;
    release dut.ntt_cpl_status;
  endtask

  always @(negedge clk) begin
    logic                     iss;
    logic                     retry;
    logic [   `LMF_UOP_W-1:0] uop;
    logic [   `LMF_TAG_W-1:0] tag;
    logic                     cpl;
    logic [   `LMF_TAG_W-1:0] cpl_tag;
    logic [`LMF_STATUS_W-1:0] status;
    if (inject_held) begin
      release_residue();
      inject_held = 0;
    end
    if (poison_held) begin
      release dut.spm_rsp_rdata[POISON_BIT];
      release dut.spm_req_wdata[STORED_POISON_BIT];
      release dut.spm_req_wdata[STORED_RESIDUE_BIT];
      poison_held = 0;
    end
    if (flip_held) begin
      release dut.spm_req_wdata[MAU_FLIP_BIT];
      release dut.spm_req_wdata[NTT_FLIP_BIT];
      flip_held = 0;
    end
    if (rst_n && inject_unit >= 0) begin
      if (inject_unit == UNIT_MAU) begin
        iss     = dut.mau_iss_valid && dut.mau_iss_ready;
        uop     = dut.mau_iss_uop;
        tag     = dut.mau_iss_tag;
        retry   = dut.mau_iss_retry;
        cpl     = dut.mau_cpl_valid;
        cpl_tag = dut.mau_cpl_tag;
      end else begin
        iss     = dut.ntt_iss_valid && dut.ntt_iss_ready;
        uop     = dut.ntt_iss_uop;
        tag     = dut.ntt_iss_tag;
        retry   = dut.ntt_iss_retry;
        cpl     = dut.ntt_cpl_valid;
        cpl_tag = dut.ntt_cpl_tag;
      end
      if (iss && uop_matches(uop, inject_ctx, inject_op, inject_dst)) begin
        if (retry) begin
          inject_retries++;
          $display("inject: reissue of tag %0d at cycle %0d", tag, cycle);
        end else if (!inject_bound) begin
          inject_bound = 1;
          inject_tag   = tag;
          $display("inject: operation 0x%02h of context %0d issued with tag %0d at cycle %0d",
                   inject_op, inject_ctx, tag, cycle);
        end
      end
      if (cpl && inject_bound && cpl_tag == inject_tag) begin
        if (inject_left > 0) begin
          force_residue(inject_unit);
          inject_held = 1;
          inject_left--;
          inject_failed++;
          $display("inject: completion of tag %0d forced to ST_RESIDUE at cycle %0d", cpl_tag,
                   cycle);
        end else begin
          status = inject_unit == UNIT_MAU ? dut.mau_cpl_status : dut.ntt_cpl_status;
          $display("inject: completion of tag %0d with status %0d at cycle %0d", cpl_tag, status,
                   cycle);
          if (status == `LMF_ST_RESIDUE) inject_failed++;
          else inject_unit = -1;
        end

        // A second failure ends the operation, so nothing more of it is watched.
        if (inject_failed == 2) inject_unit = -1;
      end
    end
    if (rst_n && flip_armed) begin
      if (inject_unit == flip_unit && inject_bound && !flip_bound) flip_bound = 1;
      if (flip_bound && dut.spm_req_valid[flip_port] && dut.spm_req_ready[flip_port]) begin
        if (flip_unit == UNIT_MAU) begin
          if (dut.spm_req_wdata[MAU_FLIP_BIT]) force dut.spm_req_wdata[MAU_FLIP_BIT] = 1'b0;
          else force dut.spm_req_wdata[MAU_FLIP_BIT] = 1'b1;
        end else begin
          if (dut.spm_req_wdata[NTT_FLIP_BIT]) force dut.spm_req_wdata[NTT_FLIP_BIT] = 1'b0;
          else force dut.spm_req_wdata[NTT_FLIP_BIT] = 1'b1;
        end
        flip_held  = 1;
        flip_armed = 0;
        $display("inject: data bit %0d of lane %0d flipped on a write of page %0d at cycle %0d",
                 FLIP_DATA_BIT, FLIP_LANE, dut.spm_req_page[flip_port*`LMF_PAGE_W+:`LMF_PAGE_W],
                 cycle);
      end
    end
    if (rst_n && poison_armed && poison_stored) begin
      if (!poison_bound && dut.dma_iss_valid && dut.dma_iss_ready && uop_matches(
              dut.dma_iss_uop, poison_ctx, poison_op, poison_dst
          )) begin
        poison_bound = 1;
        $display("inject: poison armed for tag %0d at cycle %0d", dut.dma_iss_tag, cycle);
      end else if (poison_bound && dut.spm_req_valid[`LMF_SPM_P_DMA_WR] &&
                   dut.spm_req_ready[`LMF_SPM_P_DMA_WR]) begin
        // The residue goes one off with the poison bit, as on a poisoned word that a unit writes.
        // A poison bit alone on a matching residue is an upset, which the write port fails.
        // Icarus forces a bit select only to a constant.
        force dut.spm_req_wdata[STORED_POISON_BIT] = 1'b1;
        if (dut.spm_req_wdata[STORED_RESIDUE_BIT]) force dut.spm_req_wdata[STORED_RESIDUE_BIT] = 1'b0;
        else force dut.spm_req_wdata[STORED_RESIDUE_BIT] = 1'b1;
        poison_page  = int'(dut.spm_req_page[`LMF_SPM_P_DMA_WR*`LMF_PAGE_W+:`LMF_PAGE_W]);
        poison_held  = 1;
        poison_armed = 0;
        $display("inject: poison written to lane %0d of page %0d at cycle %0d", POISON_LANE,
                 dut.spm_req_page[`LMF_SPM_P_DMA_WR*`LMF_PAGE_W+:`LMF_PAGE_W], cycle);
      end
    end
    if (rst_n && poison_armed && !poison_stored) begin
      if (!poison_bound && dut.mau_iss_valid && dut.mau_iss_ready && uop_matches(
              dut.mau_iss_uop, poison_ctx, poison_op, poison_dst
          )) begin
        poison_bound = 1;
        $display("inject: poison armed for tag %0d at cycle %0d", dut.mau_iss_tag, cycle);
      end else if (poison_bound && dut.spm_rsp_valid[`LMF_SPM_P_MAU_RD0]) begin
        force dut.spm_rsp_rdata[POISON_BIT] = 1'b1;
        poison_held  = 1;
        poison_armed = 0;
        $display("inject: poison forced on lane %0d of a source row at cycle %0d", POISON_LANE,
                 cycle);
      end
    end
  end

  // PATROL REPORTS OF THE POISONED PAGE
  always @(posedge clk) begin
    if (rst_n && dut.scrub_err_valid && poison_page >= 0 && dut.scrub_err_page == poison_page) begin
      scrub_hits++;
      $display("scrub: page %0d reported at cycle %0d", poison_page, cycle);
    end
  end

  // RETIRES BY CONTEXT
  // The retire port names only the window slot, so each slot is charged to the context of the
  // micro-operation last issued from it. Entries that are never issued to a unit, such as JOB_END
  // and FENCE, are not counted.
  localparam int TAGS = 1 << `LMF_TAG_W;
  localparam int RETIRE_LOG = 65536;
  int     tag_ctx       [TAGS];
  int     retire_skip = -1;
  int     retire_count = 0;
  longint retire_log    [RETIRE_LOG];
  byte    retire_ctx_log[RETIRE_LOG];
  int     ntt_reissues  [`LMF_CTXS];
  int     ntt_twiddles  [`LMF_CTXS];
  longint kill_done_cycle = -1;

  task automatic note_issue(input logic valid, input logic ready, input logic [`LMF_UOP_W-1:0] uop,
                            input logic [`LMF_TAG_W-1:0] tag);
    if (valid && ready) tag_ctx[tag] = int'(`LMF_UOP_CTX(uop));
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < TAGS; t++) tag_ctx[t] = -1;
    end else begin
      if (dut.ntt_cpl_valid && dut.ntt_cpl_status == `LMF_ST_TWIDDLE &&
          tag_ctx[dut.ntt_cpl_tag] >= 0)
        ntt_twiddles[tag_ctx[dut.ntt_cpl_tag]]++;
      if (dut.ret_valid && tag_ctx[dut.ret_tag] >= 0) begin
        if (tag_ctx[dut.ret_tag] != retire_skip && retire_count < RETIRE_LOG) begin
          retire_log[retire_count] = cycle;
          retire_ctx_log[retire_count] = byte'(tag_ctx[dut.ret_tag]);
          retire_count++;
        end
        tag_ctx[dut.ret_tag] = -1;
      end
      if (dut.ntt_iss_valid && dut.ntt_iss_ready && dut.ntt_iss_retry)
        ntt_reissues[`LMF_UOP_CTX(dut.ntt_iss_uop)]++;
      note_issue(dut.mau_iss_valid, dut.mau_iss_ready, dut.mau_iss_uop, dut.mau_iss_tag);
      note_issue(dut.ntt_iss_valid, dut.ntt_iss_ready, dut.ntt_iss_uop, dut.ntt_iss_tag);
      note_issue(dut.perm_iss_valid, dut.perm_iss_ready, dut.perm_iss_uop, dut.perm_iss_tag);
      note_issue(dut.scale_iss_valid, dut.scale_iss_ready, dut.scale_iss_uop, dut.scale_iss_tag);
      note_issue(dut.dma_iss_valid, dut.dma_iss_ready, dut.dma_iss_uop, dut.dma_iss_tag);
      note_issue(dut.key_iss_valid, dut.key_iss_ready, dut.key_iss_uop, dut.key_iss_tag);
      if (dut.kill_done) kill_done_cycle = cycle;
    end
  end

  // Retire rate of a window, once as the plain count and once with the count rising linearly
  // between retires, so that a window edge between two retires takes its share of the gap. The
  // second form is the one checked, because the plain count moves by a whole retire with the phase
  // of the window.
  function automatic real retires_until(input longint when);
    int lo;
    int hi;
    int mid;
    lo = 0;
    hi = retire_count;
    while (lo < hi) begin
      mid = (lo + hi) / 2;
      if (retire_log[mid] <= when) lo = mid + 1;
      else hi = mid;
    end
    if (lo == 0) return 0.0;
    if (lo == retire_count) return real'(lo - 1);
    return real'(lo - 1) +
        real'(when - retire_log[lo-1]) / real'(retire_log[lo] - retire_log[lo-1]);
  endfunction

  // Whether a counted retire of context ctx (any context for -1) came after cycle when.
  function automatic bit retired_after(input int ctx, input longint when);
    for (int k = retire_count - 1; k >= 0 && retire_log[k] > when; k--)
      if (ctx < 0 || int'(retire_ctx_log[k]) == ctx) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int retires_plain(input longint from, input longint to);
    int count;
    count = 0;
    for (int k = 0; k < retire_count; k++) if (retire_log[k] >= from && retire_log[k] < to) count++;
    return count;
  endfunction

  function automatic longint longest_gap(input longint from, input longint to);
    longint gap;
    longint last;
    gap  = 0;
    last = from;
    for (int k = 0; k < retire_count; k++) begin
      if (retire_log[k] >= from && retire_log[k] < to) begin
        if (retire_log[k] - last > gap) gap = retire_log[k] - last;
        last = retire_log[k];
      end
    end
    return (to - last > gap) ? to - last : gap;
  endfunction

  task automatic retire_rate(input string name, input longint at, input int window,
                             input int limit);
    real earlier;
    real later;
    real drop;
    longint give_up;
    while (cycle < at + window + 1) @(posedge clk);

    // The share of the gap at the end of the window needs the first retire after it.
    give_up = cycle + window;
    while (!retired_after(-1, at + window - 1) && cycle < give_up) @(posedge clk);
    if (!retired_after(-1, at + window - 1))
      $display("retire %s: no retire within %0d cycles after the window, its last gap counts none", name,
               window);
    earlier = retires_until(at - 1) - retires_until(at - 1 - window);
    later   = retires_until(at + window - 1) - retires_until(at - 1);
    $display("retire %s: %0d retires in the %0d cycles before cycle %0d, %0d after", name,
             retires_plain(at - window, at), window, at, retires_plain(at, at + window));
    $display("retire %s: %.4f per cycle before, %.4f after (interpolated)", name,
             earlier / window, later / window);
    $display("retire %s: longest gap without a retire %0d cycles before, %0d after", name,
             longest_gap(at - window, at), longest_gap(at, at + window));
    if (kill_done_cycle > at)
      $display("retire %s: %0d retires in the %0d cycles from cycle %0d to kill_done", name,
               retires_plain(at, kill_done_cycle), kill_done_cycle - at, at);
    if (retire_count == RETIRE_LOG) report("retire log full");
    else if (earlier <= 0) report($sformatf("no retires before cycle %0d", at));
    else begin
      drop = 100.0 * (earlier - later) / earlier;
      $display("figure %s = %.2f percent drop (limit %0d)", name, drop, limit);
      if (drop > real'(limit))
        report($sformatf("%s: retire rate drops by %.2f percent, limit %0d", name, drop, limit));
    end
  endtask

  // Retire rate of one context over a window before and after a mark, interpolated as in
  // retire_rate, so that the other contexts' work in the window does not count.
  function automatic real context_retires_until(input int ctx, input longint when);
    int     count;
    longint previous;
    count    = 0;
    previous = -1;
    for (int k = 0; k < retire_count; k++) begin
      if (int'(retire_ctx_log[k]) != ctx) continue;
      if (retire_log[k] > when)
        return count == 0 ? 0.0 :
            real'(count - 1) + real'(when - previous) / real'(retire_log[k] - previous);
      count++;
      previous = retire_log[k];
    end
    return count == 0 ? 0.0 : real'(count - 1);
  endfunction

  task automatic context_rate(input string name, input int ctx, input longint at, input int window,
                              input int limit);
    real earlier;
    real later;
    real drop;
    longint give_up;
    while (cycle < at + window + 1) @(posedge clk);

    // The share of the gap at the end of the window needs the context's first retire after it.
    give_up = cycle + window;
    while (!retired_after(ctx, at + window - 1) && cycle < give_up) @(posedge clk);
    if (!retired_after(ctx, at + window - 1))
      $display("retire %s: no retire within %0d cycles after the window, its last gap counts none", name,
               window);
    earlier = context_retires_until(ctx, at - 1) - context_retires_until(ctx, at - 1 - window);
    later   = context_retires_until(ctx, at + window - 1) - context_retires_until(ctx, at - 1);
    $display("retire %s: context %0d, %.2f retires in the %0d cycles before cycle %0d, %.2f after",
             name, ctx, earlier, window, at, later);
    if (retire_count == RETIRE_LOG) report("retire log full");
    else if (earlier <= 0) report($sformatf("no retires of context %0d before cycle %0d", ctx, at));
    else begin
      drop = 100.0 * (earlier - later) / earlier;
      $display("figure %s = %.2f percent drop (limit %0d)", name, drop, limit);
      if (drop > real'(limit))
        report($sformatf("%s: retire rate of context %0d drops by %.2f percent, limit %0d", name,
                         ctx, drop, limit));
    end
  endtask

  // BIND WAITS
  // Each run of cycles in which the scoreboard's bind request waits for the memory manager is
  // logged by its first cycle and length. A run still open counts up to the current cycle.
  localparam int BIND_LOG = 65536;
  int     bind_runs = 0;
  longint bind_run_start [BIND_LOG];
  longint bind_run_length[BIND_LOG];
  longint bind_wait_from = -1;

  always @(posedge clk) begin
    if (rst_n && dut.bind_valid && !dut.bind_ready) begin
      if (bind_wait_from < 0) bind_wait_from = cycle;
    end else if (bind_wait_from >= 0) begin
      if (bind_runs < BIND_LOG) begin
        bind_run_start[bind_runs]  = bind_wait_from;
        bind_run_length[bind_runs] = cycle - bind_wait_from;
        bind_runs++;
      end
      bind_wait_from = -1;
    end
  end

  function automatic longint longest_bind_wait(input longint from, input longint to);
    longint longest;
    longest = 0;
    for (int k = 0; k < bind_runs; k++)
      if (bind_run_start[k] >= from && bind_run_start[k] < to && bind_run_length[k] > longest)
        longest = bind_run_length[k];
    if (bind_wait_from >= from && bind_wait_from < to && cycle - bind_wait_from > longest)
      longest = cycle - bind_wait_from;
    return longest;
  endfunction

  // The longest bind wait from cycle at to cycle stop must not exceed the longest of the WINDOW
  // cycles before at.
  task automatic bind_wait(input string name, input longint at, input longint stop, input int window);
    longint earlier;
    longint later;
    while (cycle < stop + 1) @(posedge clk);
    earlier = longest_bind_wait(at - window, at);
    later   = longest_bind_wait(at, stop);
    $display("figure %s = %0d cycles from cycle %0d to %0d (limit %0d, the longest before)", name, later,
             at, stop, earlier);
    if (bind_runs == BIND_LOG) report("bind wait log full");
    else if (later > earlier)
      report($sformatf("%s: a bind waits %0d cycles, against %0d before", name, later, earlier));
  endtask

  // Counted retires per context in steps of STEP cycles around a cycle, for finding a pause.
  task automatic retire_trace(input longint at, input int lead, input int trail, input int step);
    int    count[`LMF_CTXS];
    int    total;
    string line;
    while (cycle < at + trail + 1) @(posedge clk);
    $display("retire trace around cycle %0d, contexts 0 to %0d", at, `LMF_CTXS - 1);
    for (longint from = at - lead; from < at + trail; from += step) begin
      total = 0;
      for (int c = 0; c < `LMF_CTXS; c++) count[c] = 0;
      for (int k = 0; k < retire_count; k++) begin
        if (retire_log[k] >= from && retire_log[k] < from + step) begin
          count[retire_ctx_log[k]]++;
          total++;
        end
      end
      line = $sformatf("retire trace %6d %3d ", from - at, total);
      for (int c = 0; c < `LMF_CTXS; c++) line = {line, $sformatf(" %0d", count[c])};
      $display("%s", line);
    end
  endtask

  // The longest gap without a counted retire from cycle at to cycle stop must not exceed the
  // longest gap of the WINDOW cycles before at.
  task automatic retire_gap(input string name, input longint at, input longint stop, input int window);
    longint earlier;
    longint later;
    while (cycle < stop + 1) @(posedge clk);
    earlier = longest_gap(at - window, at);
    later   = longest_gap(at, stop);
    $display("figure %s = %0d cycles from cycle %0d to %0d (limit %0d, the longest gap before)", name,
             later, at, stop, earlier);
    if (retire_count == RETIRE_LOG) report("retire log full");
    else if (later > earlier)
      report($sformatf("%s: a gap of %0d cycles without a retire, against %0d before", name, later,
                       earlier));
  endtask

  // TWIDDLE SLOT UPSET
  // Two bits of one word of a slot beat are flipped when the slot turns ready, which is before the
  // NTT unit can read it, and again at each later fill that the count allows. Bindings are followed
  // at the twiddle ports: a request joins the slot it is answered with and leaves it at its release.
  localparam int TW_OPEN = 8;
  int tw_open_ctx[TW_OPEN];
  int tw_open_count = 0;
  int tw_bound[2][`LMF_CTXS];
  logic [1:0] tw_ready_prev = '0;
  int tw_flip_left = 0;
  int tw_flip_beat;
  int tw_flip_slot = -1;
  int tw_flip_bound[`LMF_CTXS];

  task automatic flip_twiddle(input int slot, input int beat);
    logic [255:0] word;
    if (slot == 0)
      word = dut.u_key.u_twid.g_slot[0].u_ram.g_macros.g_bank[0].g_slice[0].g_256x256.u_macro.memory[beat];
    else
      word = dut.u_key.u_twid.g_slot[1].u_ram.g_macros.g_bank[0].g_slice[0].g_256x256.u_macro.memory[beat];
    word[41:40] = word[41:40] ^ 2'b11;
    if (slot == 0)
      dut.u_key.u_twid.g_slot[0].u_ram.g_macros.g_bank[0].g_slice[0].g_256x256.u_macro.memory[beat] = word;
    else
      dut.u_key.u_twid.g_slot[1].u_ram.g_macros.g_bank[0].g_slice[0].g_256x256.u_macro.memory[beat] = word;
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      tw_open_count = 0;
      tw_ready_prev = '0;
      for (int s = 0; s < 2; s++) for (int c = 0; c < `LMF_CTXS; c++) tw_bound[s][c] = 0;
    end else begin
      if (dut.tw_rsp_valid && tw_open_count > 0) begin
        tw_bound[dut.tw_rsp_slot][tw_open_ctx[0]]++;
        for (int k = 1; k < TW_OPEN; k++) tw_open_ctx[k-1] = tw_open_ctx[k];
        tw_open_count--;
      end
      if (dut.tw_req_valid && dut.tw_req_ready) begin
        if (tw_open_count == TW_OPEN) report("more twiddle requests open than the harness follows");
        else begin
          tw_open_ctx[tw_open_count] = int'(dut.tw_req_ctx);
          tw_open_count++;
        end
      end
      if (dut.tw_release_valid && tw_bound[dut.tw_release_slot][dut.tw_release_ctx] > 0)
        tw_bound[dut.tw_release_slot][dut.tw_release_ctx]--;
      for (int s = 0; s < 2; s++) begin
        if (tw_flip_left > 0 && dut.tw_slot_ready[s] && !tw_ready_prev[s]) begin
          flip_twiddle(s, tw_flip_beat);
          if (tw_flip_slot < 0)
            for (int c = 0; c < `LMF_CTXS; c++) tw_flip_bound[c] = tw_bound[s][c];
          tw_flip_left--;
          tw_flip_slot = s;
          $display("inject: bits 40 and 41 of beat %0d of twiddle slot %0d flipped at cycle %0d",
                   tw_flip_beat, s, cycle);
        end
      end
      tw_ready_prev = dut.tw_slot_ready;
    end
  end

  // Every context bound to the slot at the first flip must see one reissue per bound transform.
  task automatic twiddle_check(input int contexts);
    int bound;
    bound = 0;
    if (tw_flip_left > 0) report($sformatf("%0d twiddle flips never happened", tw_flip_left));
    for (int c = 0; c < `LMF_CTXS; c++) begin
      if (tw_flip_bound[c] > 0) begin
        bound++;
        $display("twiddle: context %0d bound %0d times, %0d ST_TWIDDLE completions, %0d reissues",
                 c, tw_flip_bound[c], ntt_twiddles[c], ntt_reissues[c]);
        if (ntt_reissues[c] != tw_flip_bound[c])
          report($sformatf("context %0d had %0d transforms on the slot and %0d reissues", c,
                           tw_flip_bound[c], ntt_reissues[c]));
      end else if (ntt_reissues[c] != 0)
        report($sformatf("context %0d not bound to the slot but reissued %0d transforms", c,
                         ntt_reissues[c]));
    end
    if (bound != contexts)
      report($sformatf("%0d contexts bound to the slot at the flip, expected %0d", bound,
                       contexts));
  endtask

  task automatic expect_injected(input int failed, input int retries);
    if (inject_failed != failed || inject_retries != retries)
      report($sformatf(
             "%0d failed completions and %0d reissues seen, expected %0d and %0d",
             inject_failed,
             inject_retries,
             failed,
             retries
             ));
    else $display("inject: %0d failed completions, %0d reissues", inject_failed, inject_retries);
  endtask

  always @(posedge clk) begin
    if (cycle >= longint'(watchdog)) begin
      $display("FAIL %s: watchdog after %0d cycles", test_name, cycle);
      $finish;
    end
  end

  // REGISTER ACCESS
  task automatic reg_write(input logic [15:0] addr, input logic [31:0] value);
    host.write(addr, value);
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] value);
    host.read(addr, value);
  endtask

  task automatic reg_expect(input logic [15:0] addr, input logic [31:0] value,
                            input logic [31:0] mask);
    logic [31:0] seen;
    host.read(addr, seen);
    if ((seen & mask) !== (value & mask))
      report(
          $sformatf(
          "register 0x%04h reads 0x%08h, expected 0x%08h under mask 0x%08h", addr, seen, value, mask
          ));
  endtask

  task automatic reg_poll(input logic [15:0] addr, input logic [31:0] mask,
                          input logic [31:0] value, input int tries);
    logic [31:0] seen;
    for (int attempt = 0; attempt < tries; attempt++) begin
      host.read(addr, seen);
      if ((seen & mask) === (value & mask)) return;
    end
    report($sformatf(
           "register 0x%04h still 0x%08h after %0d reads, waiting for 0x%08h under 0x%08h",
           addr,
           seen,
           tries,
           value,
           mask
           ));
  endtask

  // A ring index is a slot and a phase bit that flips on each wrap. The poll ends once the index is
  // at the expected slot or up to a ring's length past it, because a context can write its next
  // records before the host looks.
  task automatic ring_poll(input logic [15:0] addr, input int log, input logic [31:0] value,
                           input int tries);
    logic [31:0] seen;
    int position;
    int expected;
    int distance;
    expected = (int'(value[16]) << log) | int'(value & ((32'd1 << log) - 1));
    for (int attempt = 0; attempt < tries; attempt++) begin
      host.read(addr, seen);
      position = (int'(seen[16]) << log) | int'(seen & ((32'd1 << log) - 1));
      distance = (position - expected) & ((2 << log) - 1);
      if (distance < (1 << log)) return;
    end
    report($sformatf("ring index 0x%04h still 0x%08h after %0d reads, waiting for 0x%08h", addr,
                     seen, tries, value));
  endtask

  // RINGS AND RECORDS
  task automatic doorbell(input int ctx, input int tail);
    reg_write(16'(CTX_BLOCK + 16'h100 * ctx + RING_TAIL), 32'(tail));
  endtask

  function automatic longint last_aw_at(input logic [63:0] addr);
    longint found;
    int index;
    found = -1;
    for (int k = 1; k <= AW_LOG; k++) begin
      index = (aw_log_next - k + AW_LOG) % AW_LOG;
      if (aw_log_addr[index] == addr[47:0] && aw_log_cycle[index] >= doorbell_cycle) begin
        found = aw_log_cycle[index];
        break;
      end
    end
    return found;
  endfunction

  // Waits for the phase bit of a completion slot, then checks the record under its mask.
  task automatic wait_record(input logic [63:0] addr, input bit phase, input int timeout,
                             input logic [511:0] expected, input logic [511:0] mask);
    logic [511:0] seen;
    int waited;
    waited = 0;
    do begin
      @(posedge clk);
      data_mem.read_beat(addr, seen);
      waited++;
    end while (seen[31] !== phase && waited < timeout);
    if (seen[31] !== phase) begin
      report($sformatf("no completion record at 0x%0h after %0d cycles", addr, timeout));
      return;
    end
    record_cycle = last_aw_at(addr);
    for (int w = 0; w < 16; w++) begin
      if ((seen[32*w+:32] & mask[32*w+:32]) !== (expected[32*w+:32] & mask[32*w+:32]))
        report($sformatf(
               "record at 0x%0h word %0d is 0x%08h, expected 0x%08h under 0x%08h",
               addr,
               w,
               seen[32*w+:32],
               expected[32*w+:32],
               mask[32*w+:32]
               ));
    end
    $display("record at 0x%0h: status %0d code 0x%02h, %0d cycles in record, seen at cycle %0d",
             addr, seen[7:0], seen[15:8], seen[159:128], cycle);
  endtask

  // HOST MEMORY CHECK
  task automatic compare_image(input string filename);
    int fd;
    int mismatches;
    int beats;
    longint index;
    string token;
    logic [511:0] expected;
    logic [511:0] seen;
    fd = $fopen(filename, "r");
    if (fd == 0) begin
      report($sformatf("cannot open %s", filename));
      return;
    end
    mismatches = 0;
    beats = 0;
    index = 0;
    while ($fscanf(
        fd, "%s", token
    ) == 1) begin
      if (token.substr(0, 0) == "@") begin
        void'($sscanf(token.substr(1, token.len() - 1), "%h", index));
      end else begin
        void'($sscanf(token, "%h", expected));
        data_mem.read_beat(DATA_BASE + 64'(index) * 64, seen);
        if (seen !== expected) begin
          mismatches++;
          if (mismatches <= 8)
            for (int w = 0; w < 16; w++)
            if (seen[32*w+:32] !== expected[32*w+:32])
              $display(
                  "  beat at 0x%0h word %0d: 0x%08h, expected 0x%08h",
                  DATA_BASE + 64'(index) * 64,
                  w,
                  seen[32*w+:32],
                  expected[32*w+:32]
              );
        end
        beats++;
        index++;
      end
    end
    $fclose(fd);
    if (mismatches != 0)
      report($sformatf("%s: %0d of %0d beats differ", filename, mismatches, beats));
    else $display("compare %s: %0d beats match", filename, beats);
  endtask

  task automatic load_store(input string filename);
    int fd;
    int count;
    logic [31:0] addr;
    logic [31:0] value;
    fd = $fopen(filename, "r");
    if (fd == 0) begin
      report($sformatf("cannot open %s", filename));
      return;
    end
    count = 0;
    while ($fscanf(
        fd, "%h %h", addr, value
    ) == 2) begin
      reg_write(addr[15:0], value);
      count++;
    end
    $fclose(fd);
    $display("sequence store: %0d words written", count);
  endtask

  // RESET
  // The register port may take an access in the first cycle after reset, so its address and data
  // readies are left out of that cycle's check.
  function automatic void check_reset_outputs(input string when, input bit first_cycle);
    logic [12:0] outputs;
    outputs = {
      s_axil_awready && !first_cycle,
      s_axil_wready && !first_cycle,
      s_axil_bvalid,
      s_axil_arready && !first_cycle,
      s_axil_rvalid,
      m_axi_data_awvalid,
      m_axi_data_wvalid,
      m_axi_data_bready,
      m_axi_data_arvalid,
      m_axi_data_rready,
      m_axi_key_arvalid,
      m_axi_key_rready,
      irq
    };
    if (outputs !== '0)
      report($sformatf(
             {
               "outputs not low %s (awready wready bvalid arready rvalid, data awvalid wvalid ",
               "bready arvalid rready, key arvalid rready, irq): %b"
             },
             when,
             outputs
             ));
  endfunction

  // Holds rst_n low for the given cycles. With read set, a register read is presented in the first
  // cycle after reset and must be taken at the rising edge that ends it.
  task automatic reset_block(input int cycles, input bit read, input logic [15:0] addr,
                             input logic [31:0] value, input logic [31:0] mask);
    int edges;
    @(negedge clk);
    rst_n = 0;
    repeat (cycles) @(posedge clk);
    check_reset_outputs("in reset", 0);
    @(negedge clk);
    rst_n = 1;
    release_cycle = cycle;
    if (!read) begin
      @(posedge clk);
      check_reset_outputs("in the first cycle after reset", 1);
      return;
    end
    direct = 1;
    direct_arvalid = 1;
    direct_araddr = addr;
    edges = 0;
    do begin
      @(posedge clk);
      edges++;
    end while (!s_axil_arready && edges < 16);
    if (edges > 1)
      report($sformatf("first read after reset taken at edge %0d, not the first", edges));
    @(negedge clk);
    direct_arvalid = 0;
    direct_rready = 1;
    edges = 0;
    do begin
      @(posedge clk);
      edges++;
    end while (!s_axil_rvalid && edges < 64);
    if (!s_axil_rvalid) report("no read data after the first read");
    else if ((s_axil_rdata & mask) !== (value & mask))
      report($sformatf(
             "first read 0x%04h returned 0x%08h, expected 0x%08h", addr, s_axil_rdata, value));
    @(negedge clk);
    direct_rready = 0;
    direct = 0;
  endtask

  // WAITS
  task automatic wait_idle(input bit key, input int cycles, input int timeout);
    int quiet;
    int waited;
    longint requests;
    quiet = 0;
    waited = 0;
    requests = key ? key_ar_count : data_ar_count + data_aw_count;
    while (quiet < cycles && waited < timeout) begin
      @(posedge clk);
      waited++;
      if ((key ? key_mem.idle() : data_mem.idle()) &&
          requests == (key ? key_ar_count : data_ar_count + data_aw_count))
        quiet++;
      else quiet = 0;
      requests = key ? key_ar_count : data_ar_count + data_aw_count;
    end
    if (quiet < cycles)
      report($sformatf("%s memory not idle within %0d cycles", key ? "key" : "data", timeout));
  endtask

  task automatic expect_quiet(input int cycles);
    longint requests;
    requests = data_ar_count + data_aw_count + key_ar_count;
    if (!data_mem.idle() || !key_mem.idle()) report("a burst is outstanding at the idle status");
    repeat (cycles) @(posedge clk);
    if (data_ar_count + data_aw_count + key_ar_count != requests)
      report($sformatf(
             "%0d bursts started while the block reported idle",
             data_ar_count + data_aw_count + key_ar_count - requests
             ));
  endtask

  task automatic wait_writes(input int bursts, input int timeout);
    longint start;
    int waited;
    start  = data_aw_count;
    waited = 0;
    while (data_aw_count - start < bursts && waited < timeout) begin
      @(posedge clk);
      waited++;
    end
    if (data_aw_count - start < bursts)
      report(
          $sformatf(
          "only %0d of %0d write bursts within %0d cycles", data_aw_count - start, bursts, timeout
          ));
  endtask

  task automatic wait_key_reads(input int bursts, input int timeout);
    longint start;
    int waited;
    start  = key_ar_count;
    waited = 0;
    while (key_ar_count - start < bursts && waited < timeout) begin
      @(posedge clk);
      waited++;
    end
    if (key_ar_count - start < bursts)
      report($sformatf(
             "only %0d of %0d key bursts within %0d cycles", key_ar_count - start, bursts, timeout
             ));
  endtask

  // SCRIPT
  // One command per line, written by the test's prep.py. Addresses, data and masks are hexadecimal,
  // counts and cycles decimal.
  task automatic run_script(input string filename);
    int fd;
    int fields;
    string text;
    string command;
    string word;
    string name;
    longint a;
    longint b;
    longint c;
    longint d;
    longint e;
    longint allowance;
    logic [511:0] value;
    logic [511:0] mask;

    fd = $fopen(filename, "r");
    if (fd == 0) begin
      report($sformatf("cannot open %s", filename));
      finish();
    end
    while ($fgets(
        text, fd
    ) != 0) begin
      command = "";
      fields  = $sscanf(text, "%s", command);
      if (fields < 1 || command == "" || command.substr(0, 0) == "#") continue;
      if (command == "size") begin
        void'($sscanf(text, "%s %d %d", command, a, b));
        if (a != LANES || b != PAGES) begin
          report($sformatf("case written for %0d lanes and %0d pages, build has %0d and %0d", a, b,
                           LANES, PAGES));
          break;
        end
      end else if (command == "load") begin
        void'($sscanf(text, "%s %s %s", command, word, name));
        if (word == "key") key_mem.load_hex({casedir, "/", name});
        else data_mem.load_hex({casedir, "/", name});
      end else if (command == "seqstore") begin
        void'($sscanf(text, "%s %s", command, name));
        load_store({casedir, "/", name});
      end else if (command == "write") begin
        void'($sscanf(text, "%s %h %h", command, a, b));
        reg_write(16'(a), 32'(b));
      end else if (command == "read") begin
        void'($sscanf(text, "%s %h %h %h", command, a, b, c));
        reg_expect(16'(a), 32'(b), 32'(c));
      end else if (command == "poll") begin
        void'($sscanf(text, "%s %h %h %h %d", command, a, b, c, d));
        reg_poll(16'(a), 32'(b), 32'(c), int'(d));
      end else if (command == "poll_ring") begin
        void'($sscanf(text, "%s %h %d %h %d", command, a, b, c, d));
        ring_poll(16'(a), int'(b), 32'(c), int'(d));
      end else if (command == "wait") begin
        void'($sscanf(text, "%s %d", command, a));
        repeat (a) @(posedge clk);
      end else if (command == "latency") begin
        void'($sscanf(text, "%s %s %d %d", command, word, a, b));
        if (word == "key") key_mem.set_latency(int'(a), int'(b));
        else data_mem.set_latency(int'(a), int'(b));
      end else if (command == "pressure") begin
        void'($sscanf(text, "%s %s %d %d %d %d %d", command, word, a, b, c, d, e));
        if (word == "key") key_mem.set_backpressure(int'(c), int'(d));
        else data_mem.set_backpressure(int'(a), int'(b), int'(c), int'(d), int'(e));
      end else if (command == "doorbell") begin
        void'($sscanf(text, "%s %d %d", command, a, b));
        doorbell(int'(a), int'(b));
      end else if (command == "record") begin
        void'($sscanf(text, "%s %h %d %d %h %h", command, a, b, c, value, mask));
        wait_record(64'(a), b[0], int'(c), value, mask);
      end else if (command == "measure") begin
        void'($sscanf(text, "%s %d", command, a));
        figure[a] = record_cycle - doorbell_cycle;
        $display("measure %0d: doorbell at cycle %0d, record at cycle %0d, %0d cycles", a,
                 doorbell_cycle, record_cycle, figure[a]);
        if (record_cycle < 0 || doorbell_cycle < 0) report("measurement without both events");
      end else if (command == "figure") begin
        void'($sscanf(text, "%s %s %d %d %d", command, name, a, b, c));
        d = figure[a] - ((b < 0) ? 0 : figure[b]);
        $display("figure %s = %0d cycles (limit %0d)", name, d, c);
        if (figure[a] < 0 || (b >= 0 && figure[b] < 0))
          report($sformatf("%s lacks one of its measurements", name));
        else if (d <= 0) report($sformatf("%s is %0d cycles, not a duration", name, d));
        else if (c > 0 && d > c) report($sformatf("%s takes %0d cycles, limit %0d", name, d, c));
      end else if (command == "rate") begin
        // Per-operation time of a run of operations, as the difference of two measurements over
        // the operation count, checked without rounding. An optional last field allows that many
        // cycles over the whole run.
        allowance = 0;
        void'($sscanf(text, "%s %s %d %d %d %d %d", command, name, a, b, c, e, allowance));
        d = figure[a] - figure[b];
        if (c > 0 && d > 0)
          $display(
              "figure %s = %0d.%02d cycles per operation over %0d (limit %0d)",
              name,
              d / c,
              (d % c) * 100 / c,
              c,
              e
          );
        if (c <= 0) report($sformatf("%s has no operation count", name));
        else if (figure[a] < 0 || figure[b] < 0)
          report($sformatf("%s lacks one of its measurements", name));
        else if (d <= 0) report($sformatf("%s is %0d cycles for %0d, not a duration", name, d, c));
        else if (d > e * c + allowance)
          report($sformatf("%s takes %0d cycles for %0d, limit %0d each and %0d over the run", name,
                           d, c, e, allowance));
      end else if (command == "watch") begin
        void'($sscanf(text, "%s %s %h %h", command, word, a, b));
        watch_write = word == "write";
        watch_key   = word == "key";
        watch_lo    = 64'(a);
        watch_hi    = 64'(b);
        watch_cycle  = -1;
        watch_bursts = 0;
      end else if (command == "watch_count") begin
        void'($sscanf(text, "%s %d", command, a));
        $display("watch: %0d bursts to 0x%0h to 0x%0h", watch_bursts, watch_lo, watch_hi);
        if (watch_bursts != a)
          report($sformatf("%0d bursts to 0x%0h to 0x%0h, expected %0d", watch_bursts, watch_lo,
                           watch_hi, a));
      end else if (command == "mark") begin
        void'($sscanf(text, "%s %d %s %d", command, a, word, b));
        if (word == "write") figure[a] = host_write_cycle;
        else if (word == "record") figure[a] = record_cycle;
        else if (word == "latest") figure[a] = record_cycle > figure[a] ? record_cycle : figure[a];
        else if (word == "kill_done") begin
          d = 0;
          while (kill_done_cycle < host_write_cycle && d < b) begin
            @(posedge clk);
            d++;
          end
          if (kill_done_cycle < host_write_cycle)
            report($sformatf("no kill_done within %0d cycles of the last register write", b));
          figure[a] = kill_done_cycle;
        end
        else begin
          d = 0;
          while (watch_cycle < 0 && d < b) begin
            @(posedge clk);
            d++;
          end
          if (watch_cycle < 0)
            report($sformatf("no burst to 0x%0h to 0x%0h within %0d cycles", watch_lo, watch_hi, b));
          figure[a] = watch_cycle;
        end
        $display("mark %0d: %s at cycle %0d", a, word, figure[a]);
      end else if (command == "span") begin
        void'($sscanf(text, "%s %d %d %d", command, a, b, c));
        figure[a] = (figure[b] < 0 || figure[c] < 0) ? -1 : figure[b] - figure[c];
      end else if (command == "ratio") begin
        void'($sscanf(text, "%s %s %d %d %d", command, name, a, b, c));
        $display("ratio %s = %0d / %0d cycles (limit %0d percent over)", name, figure[a], figure[b],
                 c);
        if (figure[a] <= 0 || figure[b] <= 0)
          report($sformatf("%s lacks one of its measurements", name));
        else if (figure[a] * 100 > figure[b] * (100 + c))
          report($sformatf("%s is %0d cycles against %0d, over %0d percent", name, figure[a],
                           figure[b], c));
      end else if (command == "compare") begin
        void'($sscanf(text, "%s %s", command, name));
        compare_image({casedir, "/", name});
      end else if (command == "guard") begin
        void'($sscanf(text, "%s %h %h", command, a, b));
        guard_lo   = 64'(a);
        guard_hi   = 64'(b);
        guard_hits = 0;
      end else if (command == "guard_check") begin
        void'($sscanf(text, "%s %d", command, a));
        if (guard_hits > a)
          report($sformatf("%0d bursts reached 0x%0h to 0x%0h", guard_hits, guard_lo, guard_hi));
      end else if (command == "record_guard") begin
        void'($sscanf(text, "%s %h %h", command, a, b));
        record_guard_lo = 64'(a);
        record_guard_hi = 64'(b);
      end else if (command == "reset") begin
        fields = $sscanf(text, "%s %d %h %h %h", command, a, b, c, d);
        reset_block(int'(a), fields == 5, 16'(b), 32'(c), 32'(d));
      end else if (command == "initdone") begin
        void'($sscanf(text, "%s %d", command, a));
        reg_poll(16'h0004, 32'h1, 32'h1, int'(a));
        $display("INIT_DONE read %0d cycles after reset", cycle - release_cycle);
        if (cycle - release_cycle > a)
          report($sformatf(
                 "INIT_DONE seen %0d cycles after reset, limit %0d", cycle - release_cycle, a));
      end else if (command == "idle") begin
        void'($sscanf(text, "%s %s %d %d", command, word, a, b));
        wait_idle(word == "key", int'(a), int'(b));
      end else if (command == "quiet") begin
        void'($sscanf(text, "%s %d", command, a));
        expect_quiet(int'(a));
      end else if (command == "wait_writes") begin
        void'($sscanf(text, "%s %d %d", command, a, b));
        wait_writes(int'(a), int'(b));
      end else if (command == "irq") begin
        void'($sscanf(text, "%s %d", command, a));
        @(posedge clk);
        if (irq !== a[0]) report($sformatf("irq is %b, expected %0d", irq, a));
      end else if (command == "wait_keys") begin
        void'($sscanf(text, "%s %d %d", command, a, b));
        wait_key_reads(int'(a), int'(b));
      end else if (command == "error") begin
        void'($sscanf(text, "%s %s %d %h %h %d %d", command, word, a, b, c, d, e));
        if (word == "key") key_mem.inject_range_error(int'(a), 64'(b), 64'(c), 2'(d));
        else data_mem.inject_range_error(int'(a), 64'(b), 64'(c), 2'(d), e[1], e[0]);
      end else if (command == "noerror") begin
        void'($sscanf(text, "%s %s", command, word));
        if (word == "key") key_mem.clear_errors();
        else data_mem.clear_errors();
      end else if (command == "hold") begin
        void'($sscanf(text, "%s %d %h %h %d", command, a, b, c, d));
        data_mem.hold_range(int'(a), 64'(b), 64'(c), int'(d));
      end else if (command == "hold_key") begin
        void'($sscanf(text, "%s %d %h %h %d", command, a, b, c, d));
        key_mem.hold_range(int'(a), 64'(b), 64'(c), int'(d));
      end else if (command == "context_rate") begin
        void'($sscanf(text, "%s %s %d %d %d %d", command, name, a, b, c, d));
        if (figure[b] < 0) report($sformatf("%s lacks its mark", name));
        else context_rate(name, int'(a), figure[b], int'(c), int'(d));
      end else if (command == "residue") begin
        void'($sscanf(text, "%s %s %d %h %h %d", command, word, a, b, c, d));
        inject_unit    = word == "mau" ? UNIT_MAU : UNIT_NTT;
        inject_ctx     = int'(a);
        inject_op      = int'(b);
        inject_dst     = int'(c);
        inject_left    = int'(d);
        inject_failed  = 0;
        inject_retries = 0;
        inject_bound   = 0;
      end else if (command == "flip") begin
        void'($sscanf(text, "%s %s", command, word));
        flip_unit  = word == "mau" ? UNIT_MAU : UNIT_NTT;
        flip_port  = word == "mau" ? `LMF_SPM_P_MAU_WR : `LMF_SPM_P_NTT_WR;
        flip_bound = 0;
        flip_armed = 1;
      end else if (command == "flip_check") begin
        if (flip_armed) report("the flipped write never happened");
      end else if (command == "residue_check") begin
        void'($sscanf(text, "%s %d %d", command, a, b));
        expect_injected(int'(a), int'(b));
      end else if (command == "poison") begin
        void'($sscanf(text, "%s %s %d %h %h", command, word, a, b, c));
        poison_stored = word == "load";
        poison_ctx   = int'(a);
        poison_op    = int'(b);
        poison_dst   = int'(c);
        poison_bound = 0;
        poison_armed = 1;
      end else if (command == "scrub_clear") scrub_hits = 0;
      else if (command == "scrub_check") begin
        void'($sscanf(text, "%s %d", command, a));
        $display("scrub: %0d reports of page %0d since the clear", scrub_hits, poison_page);
        if (scrub_hits < a)
          report($sformatf("%0d patrol reports of page %0d, expected at least %0d", scrub_hits,
                           poison_page, a));
      end else if (command == "poison_check") begin
        if (poison_armed) report("the poisoned word never reached the scratchpad port");
      end else if (command == "drain") begin
        void'($sscanf(text, "%s %h %h", command, a, b));
        drain_record_lo = 64'(a);
        drain_record_hi = 64'(b);
        drain_ranges    = 0;
        drain_after     = 0;
        drain_issued    = 0;
        drain_late      = 0;
        drain_peak      = 0;
      end else if (command == "drain_range") begin
        void'($sscanf(text, "%s %h %h", command, a, b));
        drain_lo[drain_ranges] = 64'(a);
        drain_hi[drain_ranges] = 64'(b);
        drain_ranges++;
      end else if (command == "drain_open") begin
        void'($sscanf(text, "%s %d", command, a));
        $display("drain: %0d bursts of the context open at cycle %0d", drain_open(), cycle);
        if (drain_open() < a)
          report($sformatf("only %0d bursts of the context open, expected %0d", drain_open(), a));
      end else if (command == "drain_check") begin
        $display("drain: at most %0d bursts open at once, %0d issued, %0d after the record",
                 drain_peak, drain_issued, drain_late);
        if (!drain_after) report("no record of the faulted context was seen");
        if (drain_late != 0)
          report($sformatf("%0d bursts of the faulted context after its record", drain_late));
        drain_ranges = 0;
      end else if (command == "retire_skip") begin
        void'($sscanf(text, "%s %d", command, a));
        retire_skip = int'(a);
      end else if (command == "retire_rate") begin
        void'($sscanf(text, "%s %s %d %d %d", command, name, a, b, c));
        if (figure[a] < 0) report($sformatf("%s lacks its mark", name));
        else retire_rate(name, figure[a], int'(b), int'(c));
      end else if (command == "retire_trace") begin
        void'($sscanf(text, "%s %d %d %d %d", command, a, b, c, d));
        if (figure[a] < 0) report("retire_trace lacks its mark");
        else retire_trace(figure[a], int'(b), int'(c), int'(d));
      end else if (command == "bind_wait") begin
        void'($sscanf(text, "%s %s %d %d %d", command, name, a, b, c));
        if (figure[a] < 0 || figure[b] < 0) report($sformatf("%s lacks its marks", name));
        else bind_wait(name, figure[a], figure[b], int'(c));
      end else if (command == "retire_gap") begin
        void'($sscanf(text, "%s %s %d %d %d", command, name, a, b, c));
        if (figure[a] < 0 || figure[b] < 0) report($sformatf("%s lacks its marks", name));
        else retire_gap(name, figure[a], figure[b], int'(c));
      end else if (command == "twiddle_flip") begin
        void'($sscanf(text, "%s %d %d", command, a, b));
        tw_flip_beat = int'(a);
        tw_flip_left = int'(b);
        tw_flip_slot = -1;
        for (int c = 0; c < `LMF_CTXS; c++) begin
          ntt_reissues[c] = 0;
          ntt_twiddles[c] = 0;
          tw_flip_bound[c] = 0;
        end
      end else if (command == "twiddle_check") begin
        void'($sscanf(text, "%s %d", command, a));
        twiddle_check(int'(a));
      end else if (command.substr(0, 8) == "campaign_") campaign_command(command, text);
      else if (command == "note") $write("note %s", text.substr(5, text.len() - 1));
      else if (command == "end") break;
      else report($sformatf("unknown script command '%s'", command));
    end
    $fclose(fd);
  endtask

  function automatic void finish();
    int total;
    total = errors + host.errors + data_mem.protocol_errors + key_mem.memory.protocol_errors;
    $display("%0d cycles, data master %0d reads and %0d writes, key master %0d reads", cycle,
             data_ar_count, data_aw_count, key_ar_count);
    if (total == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, total);
    $finish;
  endfunction

  task automatic run(input string name);
    test_name = name;
    reset_block(16, 0, '0, '0, '0);
    run_script({casedir, "/script"});
    finish();
  endtask

`include "lmf_top_campaign.svh"

  // TEST SELECTION
  // The harness is the top module of a shared build and runs the test named by +test. A wrapper
  // that instantiates it calls run itself instead.
  initial begin
    string name;
    void'($value$plusargs("casedir=%s", casedir));
    void'($value$plusargs("max_cycles=%d", watchdog));
    for (int k = 0; k < FIGURES; k++) figure[k] = -1;
    for (int k = 0; k < AW_LOG; k++) begin
      aw_log_addr[k]  = '0;
      aw_log_cycle[k] = -1;
    end
    if ($value$plusargs("test=%s", name)) run(name);
  end

endmodule
