`include "lmf_defs.vh"

module tb_dma_rate;

  localparam LANES = 256;
  localparam PAGES = 2048;
  localparam LANE_W = 40;
  localparam ROW_W = LANES * LANE_W;
  localparam LOGN = 16;
  localparam WORDS = 1 << LOGN;
  localparam BEATS = WORDS / 16;
  localparam LIMB_PAGES = WORDS / (4 * LANES);
  localparam LATENCY = 512;
  localparam LIMB_ADDR = 48'h100000;
  localparam STORE_ADDR = 48'h200000;
  localparam RING_BASE = 48'h0;
  localparam RING_PERIOD = 160;  // cycles between ring requests
  localparam WATCHDOG_CYCLES = 100000;
  // Budget of the data master: 32 bursts of 16 beats per round of 512 cycles of latency, 16 of
  // transfer and 2 from the last beat on an ID to its next address, 96 % of one beat per cycle
  // once the first data has arrived.
  localparam real TARGET_RATE = 0.96;
  localparam STORE_LIMIT = 444;  // cycles of a 4,096-word store with the two-row flop queue

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  integer cycle = 0;
  integer errors = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WATCHDOG_CYCLES) begin
      $display("FAIL tb_dma_rate: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // DUT PORTS
  reg                                     iss_valid = 1'b0;
  wire                                    iss_ready;
  reg  [                  `LMF_UOP_W-1:0] iss_uop = '0;
  wire                                    cpl_valid;
  wire [                  `LMF_TAG_W-1:0] cpl_tag;
  wire [               `LMF_STATUS_W-1:0] cpl_status;
  wire                                    xlt_req_valid;
  wire [                  `LMF_TAG_W-1:0] xlt_req_tag;
  wire [                 `LMF_OPND_W-1:0] xlt_req_opnd;
  wire [                  `LMF_CNT_W-1:0] xlt_req_limb;
  wire [            `LMF_BLOCK_IDX_W-1:0] xlt_req_block;
  reg                                     xlt_rsp_valid = 1'b0;
  reg  [`LMF_BLOCK_PAGES*`LMF_PAGE_W-1:0] xlt_rsp_pages = '0;
  wire                                    spm_rd_req_valid;
  reg                                     spm_rd_req_ready = 1'b0;
  reg                                     spm_rd_rsp_valid = 1'b0;
  reg  [                       ROW_W-1:0] spm_rd_rsp_rdata = '0;
  wire                                    spm_rd_req_write;
  wire [                 `LMF_BANK_W-1:0] spm_rd_req_bank;
  wire [                 `LMF_PAGE_W-1:0] spm_rd_req_page;
  wire                                    spm_wr_req_valid;
  reg                                     spm_wr_req_ready = 1'b0;
  wire                                    spm_wr_req_write;
  wire [                 `LMF_BANK_W-1:0] spm_wr_req_bank;
  wire [                 `LMF_PAGE_W-1:0] spm_wr_req_page;
  wire [                       LANES-1:0] spm_wr_req_wen;
  wire [                       ROW_W-1:0] spm_wr_req_wdata;
  reg                                     ring_req_valid = 1'b0;
  wire                                    ring_req_ready;
  reg                                     ring_req_write = 1'b0;
  reg  [                             3:0] ring_req_ctx = '0;
  reg  [                             1:0] ring_req_kind = '0;
  reg  [                            47:0] ring_req_addr = '0;
  reg  [                             4:0] ring_req_beats = '0;
  wire                                    ring_rsp_valid;
  wire [                             3:0] ring_rsp_ctx;
  wire [                             1:0] ring_rsp_kind;
  wire [                           511:0] ring_rsp_data;
  wire                                    ring_rsp_last;
  wire                                    ring_rsp_err;
  wire                                    kill_ack;
  wire                                    dma_idle;
  wire                                    awvalid;
  wire                                    awready;
  wire [                             5:0] awid;
  wire [                            47:0] awaddr;
  wire [                             7:0] awlen;
  wire [                             2:0] awsize;
  wire [                             1:0] awburst;
  wire [                             3:0] awcache;
  wire [                             2:0] awprot;
  wire                                    wvalid;
  wire                                    wready;
  wire [                           511:0] wdata;
  wire [                            63:0] wstrb;
  wire                                    wlast;
  wire                                    bvalid;
  wire                                    bready;
  wire [                             5:0] bid;
  wire [                             1:0] bresp;
  wire                                    arvalid;
  wire                                    arready;
  wire [                             5:0] arid;
  wire [                            47:0] araddr;
  wire [                             7:0] arlen;
  wire [                             2:0] arsize;
  wire [                             1:0] arburst;
  wire [                             3:0] arcache;
  wire [                             2:0] arprot;
  wire                                    rvalid;
  wire                                    rready;
  wire [                             5:0] rid;
  wire [                           511:0] rdata;
  wire [                             1:0] rresp;
  wire                                    rlast;

  lmf_dma_top #(
      .LANES(LANES)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .iss_valid         (iss_valid),
      .iss_ready         (iss_ready),
      .iss_uop           (iss_uop),
      .iss_tag           (5'd3),
      .iss_retry         (1'b0),
      .cpl_valid         (cpl_valid),
      .cpl_tag           (cpl_tag),
      .cpl_status        (cpl_status),
      .xlt_req_valid     (xlt_req_valid),
      .xlt_req_ready     (1'b1),
      .xlt_req_tag       (xlt_req_tag),
      .xlt_req_opnd      (xlt_req_opnd),
      .xlt_req_limb      (xlt_req_limb),
      .xlt_req_block     (xlt_req_block),
      .xlt_rsp_valid     (xlt_rsp_valid),
      .xlt_rsp_pages     (xlt_rsp_pages),
      .xlt_rsp_err       (1'b0),
      .spm_rd_req_valid  (spm_rd_req_valid),
      .spm_rd_req_ready  (spm_rd_req_ready),
      .spm_rd_req_write  (spm_rd_req_write),
      .spm_rd_req_bank   (spm_rd_req_bank),
      .spm_rd_req_page   (spm_rd_req_page),
      .spm_rd_rsp_valid  (spm_rd_rsp_valid),
      .spm_rd_rsp_rdata  (spm_rd_rsp_rdata),
      .spm_wr_req_valid  (spm_wr_req_valid),
      .spm_wr_req_ready  (spm_wr_req_ready),
      .spm_wr_req_write  (spm_wr_req_write),
      .spm_wr_req_bank   (spm_wr_req_bank),
      .spm_wr_req_page   (spm_wr_req_page),
      .spm_wr_req_wen    (spm_wr_req_wen),
      .spm_wr_req_wdata  (spm_wr_req_wdata),
      .spm_wr_err        (1'b0),
      .ring_req_valid    (ring_req_valid),
      .ring_req_ready    (ring_req_ready),
      .ring_req_write    (ring_req_write),
      .ring_req_ctx      (ring_req_ctx),
      .ring_req_kind     (ring_req_kind),
      .ring_req_addr     (ring_req_addr),
      .ring_req_beats    (ring_req_beats),
      .ring_req_wdata    ({16{32'h5eed_0001}}),
      .ring_rsp_valid    (ring_rsp_valid),
      .ring_rsp_ctx      (ring_rsp_ctx),
      .ring_rsp_kind     (ring_rsp_kind),
      .ring_rsp_data     (ring_rsp_data),
      .ring_rsp_last     (ring_rsp_last),
      .ring_rsp_err      (ring_rsp_err),
      .m_axi_data_awvalid(awvalid),
      .m_axi_data_awready(awready),
      .m_axi_data_awid   (awid),
      .m_axi_data_awaddr (awaddr),
      .m_axi_data_awlen  (awlen),
      .m_axi_data_awsize (awsize),
      .m_axi_data_awburst(awburst),
      .m_axi_data_awcache(awcache),
      .m_axi_data_awprot (awprot),
      .m_axi_data_wvalid (wvalid),
      .m_axi_data_wready (wready),
      .m_axi_data_wdata  (wdata),
      .m_axi_data_wstrb  (wstrb),
      .m_axi_data_wlast  (wlast),
      .m_axi_data_bvalid (bvalid),
      .m_axi_data_bready (bready),
      .m_axi_data_bid    (bid),
      .m_axi_data_bresp  (bresp),
      .m_axi_data_arvalid(arvalid),
      .m_axi_data_arready(arready),
      .m_axi_data_arid   (arid),
      .m_axi_data_araddr (araddr),
      .m_axi_data_arlen  (arlen),
      .m_axi_data_arsize (arsize),
      .m_axi_data_arburst(arburst),
      .m_axi_data_arcache(arcache),
      .m_axi_data_arprot (arprot),
      .m_axi_data_rvalid (rvalid),
      .m_axi_data_rready (rready),
      .m_axi_data_rid    (rid),
      .m_axi_data_rdata  (rdata),
      .m_axi_data_rresp  (rresp),
      .m_axi_data_rlast  (rlast),
      .kill_valid        (1'b0),
      .kill_ctx          (4'd0),
      .kill_ack          (kill_ack),
      .dma_idle          (dma_idle)
  );

  lmf_axi_mem_model #(
      .MEM_BYTES   (64'd4194304),
      .NAME        ("mem"),
      .SEED        (5),
      .EXPECT_CACHE(3),
      .EXPECT_PROT (0),
      .FULL_BEATS  (1)
  ) u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_awid   (awid),
      .s_axi_awaddr (awaddr),
      .s_axi_awlen  (awlen),
      .s_axi_awsize (awsize),
      .s_axi_awburst(awburst),
      .s_axi_awcache(awcache),
      .s_axi_awprot (awprot),
      .s_axi_wvalid (wvalid),
      .s_axi_wready (wready),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  (wstrb),
      .s_axi_wlast  (wlast),
      .s_axi_bvalid (bvalid),
      .s_axi_bready (bready),
      .s_axi_bid    (bid),
      .s_axi_bresp  (bresp),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_arid   (arid),
      .s_axi_araddr (araddr),
      .s_axi_arlen  (arlen),
      .s_axi_arsize (arsize),
      .s_axi_arburst(arburst),
      .s_axi_arcache(arcache),
      .s_axi_arprot (arprot),
      .s_axi_rvalid (rvalid),
      .s_axi_rready (rready),
      .s_axi_rid    (rid),
      .s_axi_rdata  (rdata),
      .s_axi_rresp  (rresp),
      .s_axi_rlast  (rlast)
  );

  // TRANSLATION: page p of the limb is page 100 + p, answered two cycles later
  reg [6:0] xlt_block_q[8];
  integer xlt_due_q[8];
  integer xlt_head = 0;
  integer xlt_tail = 0;

  always @(posedge clk) begin
    xlt_rsp_valid <= 1'b0;
    if (xlt_req_valid) begin
      xlt_block_q[xlt_tail%8] = xlt_req_block;
      xlt_due_q[xlt_tail%8] = cycle + 2;
      xlt_tail = xlt_tail + 1;
    end
    if (xlt_head != xlt_tail && xlt_due_q[xlt_head%8] <= cycle) begin
      xlt_rsp_valid <= 1'b1;
      for (int p = 0; p < 8; p++)
      xlt_rsp_pages[p*11+:11] <= 11'(100 + xlt_block_q[xlt_head%8] * 8 + p);
      xlt_head = xlt_head + 1;
    end
  end

  // SCRATCHPAD WRITE PORT: rows checked as they arrive, one in eight cycles refused
  integer rows_written = 0;

  always @(posedge clk) begin
    integer row;
    logic [31:0] host;
    spm_wr_req_ready <= ($urandom % 8) != 0;
    if (spm_wr_req_valid && spm_wr_req_ready) begin
      row = (spm_wr_req_page - 100) * 4 + spm_wr_req_bank;
      for (int lane = 0; lane < LANES; lane += 37) begin
        u_mem.read_word(LIMB_ADDR + 4 * (row * LANES + lane), host);
        if (spm_wr_req_wdata[lane*LANE_W+:32] !== host) begin
          errors++;
          if (errors < 5) $display("FAIL tb_dma_rate: row %0d lane %0d", row, lane);
        end
      end
      rows_written++;
    end
  end

  // SCRATCHPAD READ PORT: word of lane l in page p, bank b is a fixed function of them, three
  // cycles after the request is taken
  logic [ROW_W-1:0] rd_pipe[3];
  logic [2:0] rd_pipe_valid = 3'b000;

  function automatic logic [31:0] source_word(input integer page, input integer bank,
                                              input integer lane);
    source_word = 32'(page * 7919 + bank * 104729 + lane * 31) % 32'h7fff_ffff;
  endfunction

  always @(posedge clk) begin
    logic [ROW_W-1:0] row;
    logic [31:0] value;
    if (spm_rd_req_valid && spm_rd_req_ready) begin
      for (int lane = 0; lane < LANES; lane++) begin
        value = source_word(spm_rd_req_page, spm_rd_req_bank, lane);
        row[lane*LANE_W+:LANE_W] = {1'b0, 7'(value % 127), value};
      end
    end
    rd_pipe[0] <= row;
    rd_pipe[1] <= rd_pipe[0];
    rd_pipe[2] <= rd_pipe[1];
    rd_pipe_valid <= {rd_pipe_valid[1:0], spm_rd_req_valid && spm_rd_req_ready};
    spm_rd_rsp_valid <= rd_pipe_valid[1];
    spm_rd_rsp_rdata <= rd_pipe[1];
    spm_rd_req_ready <= ($urandom % 8) != 0;
  end

  // RING TRAFFIC: a descriptor fetch, a parameter fetch or a record every RING_PERIOD cycles
  // The requests rotate over the 16 contexts, so that, as from the context manager, no context has
  // two requests of one kind outstanding.
  integer ring_requests = 0;
  integer ring_enable = 0;
  integer ring_beats = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ring_req_valid <= 1'b0;
    end else begin
      if (ring_req_valid && ring_req_ready) begin
        ring_req_valid <= 1'b0;
        ring_requests++;
      end
      if (!ring_req_valid && ring_enable != 0 && cycle % RING_PERIOD == 0) begin
        ring_req_valid <= 1'b1;
        ring_req_write <= (ring_requests % 3 == 2);
        ring_req_ctx <= 4'(ring_requests % 16);
        ring_req_kind <= 2'(ring_requests % 3);
        ring_req_addr <= RING_BASE + 48'h1000 * (ring_requests % 16);
        ring_req_beats <= (ring_requests % 3 == 0) ? 5'd16 : ((ring_requests % 3 == 1) ? 5'd5 : 5'd1);
      end
      if (ring_rsp_valid && ring_rsp_kind != 2'd2) ring_beats++;
    end
  end

  // SEQUENCE
  integer start_cycle;
  integer first_beat_cycle;
  integer end_cycle;
  integer ring_beats_start;
  integer seed = 7;

  always @(posedge clk) begin
    if (rvalid && rready && rid < 32 && first_beat_cycle < 0) first_beat_cycle = cycle;
  end

  // Load the limb once and return the cycles from issue to completion.
  task automatic load_limb(output integer cycles, output real data_rate, output real bus_rate);
    first_beat_cycle = -1;
    rows_written = 0;
    ring_beats_start = ring_beats;
    `LMF_UOP_CTX(iss_uop) = 4'd2;
    `LMF_UOP_OP(iss_uop) = `LMF_OP_LOAD;
    `LMF_UOP_CNT(iss_uop) = 3'd0;
    `LMF_UOP_LOGN(iss_uop) = 5'(LOGN);
    `LMF_UOP_ADDR(iss_uop) = LIMB_ADDR;
    `LMF_UOP_STRIDE(iss_uop) = 32'(4 * WORDS);
    iss_valid <= 1'b1;
    @(posedge clk);
    while (!iss_ready) @(posedge clk);
    start_cycle = cycle;
    iss_valid <= 1'b0;
    while (!cpl_valid) @(posedge clk);
    end_cycle = cycle;
    if (cpl_status != `LMF_ST_CLEAN) begin
      errors++;
      $display("FAIL tb_dma_rate: status %0d", cpl_status);
    end
    if (rows_written != WORDS / LANES) begin
      errors++;
      $display("FAIL tb_dma_rate: %0d rows written", rows_written);
    end
    cycles = end_cycle - start_cycle;
    data_rate = 1.0 * BEATS / (end_cycle - first_beat_cycle);
    bus_rate = 1.0 * (BEATS + ring_beats - ring_beats_start) / (end_cycle - first_beat_cycle);
  endtask

  integer quiet_cycles;
  integer busy_cycles;
  real quiet_rate;
  real busy_rate;
  real busy_bus;
  real unused_rate;

  initial begin
    seed = $urandom(seed);
    for (int beat = 0; beat < BEATS; beat++) begin
      logic [511:0] value;
      for (int w = 0; w < 16; w++) value[w*32+:32] = $urandom % 32'h7fff_ffff;
      u_mem.write_beat(LIMB_ADDR + 64 * beat, value);
    end
    u_mem.set_latency(LATENCY, LATENCY);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);

    load_limb(quiet_cycles, quiet_rate, unused_rate);
    repeat (1000) @(posedge clk);
    ring_enable = 1;
    repeat (1000) @(posedge clk);
    load_limb(busy_cycles, busy_rate, busy_bus);

    $display("DMA limb load: %0d beats in %0d cycles", BEATS, busy_cycles);
    $display(
        "tb_dma_rate: with ring traffic, %0.3f data beats per cycle after the first, %0.3f with ring beats",
        busy_rate, busy_bus);
    $display("tb_dma_rate: alone, %0d cycles, %0.3f data beats per cycle after the first",
             quiet_cycles, quiet_rate);
    if (quiet_rate < TARGET_RATE) begin
      errors++;
      $display("FAIL tb_dma_rate: %0.3f beats per cycle alone is below the %0.2f budget",
               quiet_rate, TARGET_RATE);
    end
    if (busy_bus < TARGET_RATE) begin
      errors++;
      $display(
          "FAIL tb_dma_rate: %0.3f beats per cycle with ring traffic is below the %0.2f budget",
          busy_bus, TARGET_RATE);
    end
    // a store of a 4,096-word limb at full lane count, checked word by word
    u_mem.set_latency(40, 80);
    `LMF_UOP_OP(iss_uop)   = `LMF_OP_STORE;
    `LMF_UOP_LOGN(iss_uop) = 5'd12;
    `LMF_UOP_ADDR(iss_uop) = STORE_ADDR;
    iss_valid <= 1'b1;
    @(posedge clk);
    while (!iss_ready) @(posedge clk);
    start_cycle = cycle;
    iss_valid <= 1'b0;
    while (!cpl_valid) @(posedge clk);
    if (cpl_status != `LMF_ST_CLEAN) begin
      errors++;
      $display("FAIL tb_dma_rate: store status %0d", cpl_status);
    end
    for (int w = 0; w < 4096; w++) begin
      logic [31:0] host;
      u_mem.read_word(STORE_ADDR + 4 * w, host);
      if (host !== source_word(100 + (w / LANES) / 4, (w / LANES) % 4, w % LANES)) begin
        errors++;
        if (errors < 5) $display("FAIL tb_dma_rate: stored word %0d is %h", w, host);
      end
    end
    $display("tb_dma_rate: 4,096-word store in %0d cycles", cycle - start_cycle);
    if (cycle - start_cycle > STORE_LIMIT) begin
      errors++;
      $display("FAIL tb_dma_rate: the store took more than %0d cycles", STORE_LIMIT);
    end

    if (errors == 0) $display("PASS tb_dma_rate");
    $finish;
  end

endmodule
