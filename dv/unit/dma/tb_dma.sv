`include "lmf_defs.vh"

module tb_dma;

  localparam LANES = 32;
  localparam PAGES = 2048;
  localparam LANE_W = 40;
  localparam ROW_W = LANES * LANE_W;
  localparam WATCHDOG_CYCLES = 400000;
  localparam MEM_BYTES = 64'd8388608;
  localparam TAGS = 32;
  localparam MAX_LIMBS = 4;
  localparam MAX_LIMB_PAGES = 32;  // N = 4,096 at 32 lanes
  localparam OP_REGION = 32'h20000;
  localparam OP_BASE = 32'h40000;
  localparam RING_READ_BASE = 32'h0;
  localparam RING_WRITE_BASE = 32'h20000;
  localparam RING_CTX_BASE = 10;
  localparam RING_CTXS = 6;
  localparam RING_READ_LINES = 128;  // read region of each ring context
  localparam NO_CTX = 16;

  localparam KIND_LOAD = 0;
  localparam KIND_STORE = 1;
  localparam ANY_STATUS = 8;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  integer cycle = 0;
  integer errors = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WATCHDOG_CYCLES) begin
      $display("FAIL tb_dma: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  task automatic fail(input string message);
    errors = errors + 1;
    if (errors <= 20) $display("FAIL tb_dma: %s (cycle %0d)", message, cycle);
  endtask

  // ===============================================================================================
  // DUT
  // ===============================================================================================
  reg                                     iss_valid = 1'b0;
  wire                                    iss_ready;
  reg  [                  `LMF_UOP_W-1:0] iss_uop = '0;
  reg  [                  `LMF_TAG_W-1:0] iss_tag = '0;
  wire                                    cpl_valid;
  wire [                  `LMF_TAG_W-1:0] cpl_tag;
  wire [               `LMF_STATUS_W-1:0] cpl_status;
  wire                                    xlt_req_valid;
  reg                                     xlt_req_ready = 1'b0;
  wire [                  `LMF_TAG_W-1:0] xlt_req_tag;
  wire [                 `LMF_OPND_W-1:0] xlt_req_opnd;
  wire [                  `LMF_CNT_W-1:0] xlt_req_limb;
  wire [            `LMF_BLOCK_IDX_W-1:0] xlt_req_block;
  reg                                     xlt_rsp_valid = 1'b0;
  reg  [`LMF_BLOCK_PAGES*`LMF_PAGE_W-1:0] xlt_rsp_pages = '0;
  reg                                     xlt_rsp_err = 1'b0;
  wire                                    spm_rd_req_valid;
  reg                                     spm_rd_req_ready = 1'b0;
  wire                                    spm_rd_req_write;
  wire [                 `LMF_BANK_W-1:0] spm_rd_req_bank;
  wire [                 `LMF_PAGE_W-1:0] spm_rd_req_page;
  reg                                     spm_rd_rsp_valid = 1'b0;
  reg  [                       ROW_W-1:0] spm_rd_rsp_rdata = '0;
  wire                                    spm_wr_req_valid;
  reg                                     spm_wr_req_ready = 1'b0;
  wire                                    spm_wr_req_write;
  wire [                 `LMF_BANK_W-1:0] spm_wr_req_bank;
  wire [                 `LMF_PAGE_W-1:0] spm_wr_req_page;
  wire [                       LANES-1:0] spm_wr_req_wen;
  wire [                       ROW_W-1:0] spm_wr_req_wdata;
  reg                                     spm_wr_err = 1'b0;
  reg                                     ring_req_valid = 1'b0;
  wire                                    ring_req_ready;
  reg                                     ring_req_write = 1'b0;
  reg  [                             3:0] ring_req_ctx = '0;
  reg  [                             1:0] ring_req_kind = '0;
  reg  [                            47:0] ring_req_addr = '0;
  reg  [                             4:0] ring_req_beats = '0;
  reg  [                           511:0] ring_req_wdata = '0;
  wire                                    ring_rsp_valid;
  wire [                             3:0] ring_rsp_ctx;
  wire [                             1:0] ring_rsp_kind;
  wire [                           511:0] ring_rsp_data;
  wire                                    ring_rsp_last;
  wire                                    ring_rsp_err;
  reg                                     kill_valid = 1'b0;
  reg  [                             3:0] kill_ctx = '0;
  wire                                    kill_ack;
  wire [                            15:0] ctx_bursts;
  wire [                             1:0] bus_err;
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
      .iss_tag           (iss_tag),
      .iss_retry         (1'b0),
      .cpl_valid         (cpl_valid),
      .cpl_tag           (cpl_tag),
      .cpl_status        (cpl_status),
      .xlt_req_valid     (xlt_req_valid),
      .xlt_req_ready     (xlt_req_ready),
      .xlt_req_tag       (xlt_req_tag),
      .xlt_req_opnd      (xlt_req_opnd),
      .xlt_req_limb      (xlt_req_limb),
      .xlt_req_block     (xlt_req_block),
      .xlt_rsp_valid     (xlt_rsp_valid),
      .xlt_rsp_pages     (xlt_rsp_pages),
      .xlt_rsp_err       (xlt_rsp_err),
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
      .spm_wr_err        (spm_wr_err),
      .ring_req_valid    (ring_req_valid),
      .ring_req_ready    (ring_req_ready),
      .ring_req_write    (ring_req_write),
      .ring_req_ctx      (ring_req_ctx),
      .ring_req_kind     (ring_req_kind),
      .ring_req_addr     (ring_req_addr),
      .ring_req_beats    (ring_req_beats),
      .ring_req_wdata    (ring_req_wdata),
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
      .kill_valid        (kill_valid),
      .kill_ctx          (kill_ctx),
      .kill_ack          (kill_ack),
      .ctx_bursts        (ctx_bursts),
      .bus_err           (bus_err),
      .dma_idle          (dma_idle)
  );

  // Error pulses, one per burst answered with an error
  integer rd_err_pulses = 0;
  integer wr_err_pulses = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (bus_err[0]) rd_err_pulses = rd_err_pulses + 1;
      if (bus_err[1]) wr_err_pulses = wr_err_pulses + 1;
    end
  end

  lmf_axi_mem_model #(
      .MEM_BYTES   (MEM_BYTES),
      .NAME        ("mem"),
      .SEED        (11),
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

  // ===============================================================================================
  // OPERATION TABLE
  // ===============================================================================================
  integer        op_active [ TAGS];
  integer        op_kind   [ TAGS];
  integer        op_ctx    [ TAGS];
  integer        op_cnt    [ TAGS];
  integer        op_logn   [ TAGS];
  logic   [47:0] op_addr   [ TAGS];
  logic   [31:0] op_stride [ TAGS];
  integer        op_expect [ TAGS];
  integer        op_done   [ TAGS];
  integer        op_status [ TAGS];
  integer        op_xlt_err[ TAGS];
  integer        op_pages  [ TAGS] [MAX_LIMBS][MAX_LIMB_PAGES];
  reg            page_used [PAGES];

  function automatic integer limb_pages(input integer logn);
    limb_pages = (1 << logn) / (4 * LANES);
  endfunction

  function automatic logic [47:0] op_end(input integer tag);
    op_end = op_addr[tag] + op_cnt[tag] * op_stride[tag] + 4 * (1 << op_logn[tag]);
  endfunction

  function automatic integer ctx_of_addr(input logic [47:0] addr);
    ctx_of_addr = NO_CTX;
    for (int tag = 0; tag < TAGS; tag++) begin
      if (op_active[tag] && addr >= op_addr[tag] && addr < op_end(tag)) ctx_of_addr = op_ctx[tag];
    end
  endfunction

  // SCRATCHPAD CONTENTS
  logic [LANE_W-1:0] spm_mem[PAGES*4*LANES];
  integer spm_written[PAGES];  // last cycle each page was written

  function automatic integer spm_index(input integer page, input integer bank, input integer lane);
    spm_index = (page * 4 + bank) * LANES + lane;
  endfunction

  function automatic logic [LANE_W-1:0] lane_word(input logic [31:0] data);
    lane_word = {1'b0, 7'(data % 127), data};
  endfunction

  // word w of limb `limb` of operation `tag`
  function automatic integer word_index(input integer tag, input integer limb, input integer w);
    integer row;
    row = w / LANES;
    word_index = spm_index(op_pages[tag][limb][row/4], row % 4, w % LANES);
  endfunction

  task automatic alloc_pages(input integer tag);
    integer page;
    for (int limb = 0; limb <= op_cnt[tag]; limb++) begin
      for (int index = 0; index < limb_pages(op_logn[tag]); index++) begin
        page = $urandom % PAGES;
        while (page_used[page]) page = (page + 1) % PAGES;
        page_used[page] = 1;
        op_pages[tag][limb][index] = page;
      end
    end
  endtask

  task automatic free_pages(input integer tag);
    for (int limb = 0; limb <= op_cnt[tag]; limb++) begin
      for (int index = 0; index < limb_pages(op_logn[tag]); index++) begin
        page_used[op_pages[tag][limb][index]] = 0;
      end
    end
  endtask

  // ===============================================================================================
  // ISSUE DRIVER
  // ===============================================================================================
  // Operations wait in a queue and go to the port in order. An entry preloaded during reset is on
  // the port in the first cycle after reset.
  integer issue_queue[64];
  integer issue_head = 0;
  integer issue_tail = 0;
  integer preload_tag = -1;

  function automatic logic [`LMF_UOP_W-1:0] make_uop(input integer tag);
    logic [`LMF_UOP_W-1:0] uop;
    uop = '0;
    `LMF_UOP_CTX(uop) = op_ctx[tag][3:0];
    `LMF_UOP_OP(uop) = (op_kind[tag] == KIND_STORE) ? `LMF_OP_STORE : `LMF_OP_LOAD;
    `LMF_UOP_CNT(uop) = op_cnt[tag][2:0];
    `LMF_UOP_LOGN(uop) = op_logn[tag][4:0];
    `LMF_UOP_DST(uop) = 8'(tag);
    `LMF_UOP_SRC0(uop) = 8'(tag + 64);
    `LMF_UOP_ADDR(uop) = op_addr[tag];
    `LMF_UOP_STRIDE(uop) = op_stride[tag];
    make_uop = uop;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_head <= 0;
      issue_tail <= 0;
      iss_valid  <= 1'b0;
      if (preload_tag >= 0) begin
        iss_valid <= 1'b1;
        iss_uop   <= make_uop(preload_tag);
        iss_tag   <= 5'(preload_tag);
      end
    end else begin
      if (iss_valid && iss_ready) iss_valid <= 1'b0;
      if ((!iss_valid || iss_ready) && issue_head != issue_tail) begin
        iss_valid  <= 1'b1;
        iss_uop    <= make_uop(issue_queue[issue_head%64]);
        iss_tag    <= 5'(issue_queue[issue_head%64]);
        issue_head <= issue_head + 1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && cpl_valid) begin
      if (!op_active[cpl_tag] || op_done[cpl_tag])
        fail($sformatf("unexpected completion of tag %0d", cpl_tag));
      op_done[cpl_tag]   = 1;
      op_status[cpl_tag] = cpl_status;
    end
  end

  // ===============================================================================================
  // TRANSLATION MODEL
  // ===============================================================================================
  integer xlt_tag_q[16];
  integer xlt_opnd_q[16];
  integer xlt_limb_q[16];
  integer xlt_block_q[16];
  integer xlt_due_q[16];
  integer xlt_head = 0;
  integer xlt_tail = 0;
  integer xlt_ready_pct = 80;

  always @(posedge clk) begin
    integer tag;
    integer index;
    if (!rst_n) begin
      xlt_head <= 0;
      xlt_tail <= 0;
      xlt_req_ready <= 1'b0;
      xlt_rsp_valid <= 1'b0;
    end else begin
      xlt_rsp_valid <= 1'b0;
      if (xlt_req_valid && xlt_req_ready) begin
        xlt_tag_q[xlt_tail%16]   = xlt_req_tag;
        xlt_opnd_q[xlt_tail%16]  = xlt_req_opnd;
        xlt_limb_q[xlt_tail%16]  = xlt_req_limb;
        xlt_block_q[xlt_tail%16] = xlt_req_block;
        xlt_due_q[xlt_tail%16]   = cycle + 1 + ($urandom % 6);
        if (xlt_tail != xlt_head && xlt_due_q[xlt_tail%16] <= xlt_due_q[(xlt_tail+15)%16])
          xlt_due_q[xlt_tail%16] = xlt_due_q[(xlt_tail+15)%16] + 1;
        xlt_tail = xlt_tail + 1;
      end
      if (xlt_head != xlt_tail && xlt_due_q[xlt_head%16] <= cycle) begin
        tag = xlt_tag_q[xlt_head%16];
        xlt_rsp_valid <= 1'b1;
        xlt_rsp_err   <= (op_xlt_err[tag] != 0);
        if (!op_active[tag]) fail($sformatf("translation for idle tag %0d", tag));
        if (xlt_opnd_q[xlt_head%16] != ((op_kind[tag] == KIND_STORE) ? `LMF_OPND_SRC0 : `LMF_OPND_DST))
          fail($sformatf("tag %0d translated operand %0d", tag, xlt_opnd_q[xlt_head%16]));
        if (xlt_limb_q[xlt_head%16] > op_cnt[tag]) fail("translation limb out of range");
        for (int p = 0; p < 8; p++) begin
          index = xlt_block_q[xlt_head%16] * 8 + p;
          xlt_rsp_pages[p*11+:11] <= (index < limb_pages(
              op_logn[tag]
          )) ? 11'(op_pages[tag][xlt_limb_q[xlt_head%16]][index]) : 11'd0;
        end
        xlt_head = xlt_head + 1;
      end
      xlt_req_ready <= ((xlt_tail - xlt_head) < 12) && (($urandom % 100) < xlt_ready_pct);
    end
  end

  // ===============================================================================================
  // SCRATCHPAD MODEL
  // ===============================================================================================
  integer spm_ready_pct = 75;
  integer spm_wr_ready_pct = 75;
  logic [ROW_W-1:0] rd_pipe[3];
  logic [2:0] rd_pipe_valid = 3'b000;
  logic [1:0] wr_err_pipe = 2'b00;
  integer spm_rows_written = 0;
  integer spm_kill_guard_ctx = -1;
  integer spm_kill_guard_cycle = 0;

  always @(posedge clk) begin
    logic [ROW_W-1:0] row;
    logic mismatch;
    integer page;
    if (!rst_n) begin
      rd_pipe_valid    <= 3'b000;
      wr_err_pipe      <= 2'b00;
      spm_rd_req_ready <= 1'b0;
      spm_wr_req_ready <= 1'b0;
      spm_rd_rsp_valid <= 1'b0;
      spm_wr_err       <= 1'b0;
    end else begin
      // read port, data exactly three cycles after the accepting cycle
      if (spm_rd_req_valid && spm_rd_req_ready) begin
        if (spm_rd_req_write) fail("write on the read port");
        for (int lane = 0; lane < LANES; lane++)
        row[lane*LANE_W+:LANE_W] = spm_mem[spm_index(spm_rd_req_page, spm_rd_req_bank, lane)];
      end
      rd_pipe[0] <= row;
      rd_pipe[1] <= rd_pipe[0];
      rd_pipe[2] <= rd_pipe[1];
      rd_pipe_valid <= {rd_pipe_valid[1:0], spm_rd_req_valid && spm_rd_req_ready};
      spm_rd_rsp_valid <= rd_pipe_valid[1];
      spm_rd_rsp_rdata <= rd_pipe[1];

      // write port, residue check result two cycles after the accepting cycle
      mismatch = 1'b0;
      if (spm_wr_req_valid && spm_wr_req_ready) begin
        if (!spm_wr_req_write) fail("read on the write port");
        if (spm_wr_req_wen != {LANES{1'b1}}) fail("partial row write");
        page = spm_wr_req_page;
        spm_written[page] = cycle;
        spm_rows_written = spm_rows_written + 1;
        for (int lane = 0; lane < LANES; lane++) begin
          if (!spm_wr_req_wdata[lane*LANE_W+39] &&
              spm_wr_req_wdata[lane*LANE_W+32+:7] != 7'(spm_wr_req_wdata[lane*LANE_W+:32] % 127))
            mismatch = 1'b1;
          spm_mem[spm_index(spm_wr_req_page, spm_wr_req_bank, lane)] =
              spm_wr_req_wdata[lane*LANE_W+:LANE_W];
        end
        if (!page_used[page]) fail($sformatf("write to unallocated page %0d", page));
      end
      wr_err_pipe <= {wr_err_pipe[0], mismatch};
      spm_wr_err <= wr_err_pipe[0];

      spm_rd_req_ready <= ($urandom % 100) < spm_ready_pct;
      spm_wr_req_ready <= ($urandom % 100) < spm_wr_ready_pct;
    end
  end

  // ===============================================================================================
  // RING MODEL
  // ===============================================================================================
  integer ring_enable = 0;
  integer ring_open[RING_CTXS];
  integer ring_is_write[RING_CTXS];
  integer ring_kind[RING_CTXS];
  logic [47:0] ring_addr[RING_CTXS];
  integer ring_beats[RING_CTXS];
  integer ring_got[RING_CTXS];
  logic [511:0] ring_data[RING_CTXS];
  integer ring_done = 0;
  integer ring_done_ctx[RING_CTXS];

  function automatic logic [511:0] random_beat();
    logic [511:0] beat;
    for (int w = 0; w < 16; w++) beat[w*32+:32] = $urandom;
    random_beat = beat;
  endfunction

  always @(posedge clk) begin
    integer slot;
    integer first;
    if (!rst_n) begin
      ring_req_valid <= 1'b0;
      for (int s = 0; s < RING_CTXS; s++) begin
        ring_open[s] = 0;
        ring_done_ctx[s] = 0;
      end
    end else begin
      if (ring_req_valid && ring_req_ready) begin
        ring_req_valid <= 1'b0;
        slot = ring_req_ctx - RING_CTX_BASE;
        ring_open[slot] = 1;
      end
      if (!ring_req_valid || ring_req_ready) begin
        slot = -1;
        for (int s = RING_CTXS - 1; s >= 0; s--)
        if (!ring_open[s] && !(ring_req_valid && ring_req_ctx == s + RING_CTX_BASE)) slot = s;
        if (ring_enable != 0 && slot >= 0 && ($urandom % 100) < 20) begin
          ring_is_write[slot] = ($urandom % 3) == 0;
          ring_got[slot] = 0;
          // Each slot writes its records to its own part of the region, because records of two
          // slots to one address may land in either order. Each also reads its own part, so that
          // the reads of one slot can be held.
          if (ring_is_write[slot]) begin
            ring_addr[slot]  = RING_WRITE_BASE + 64 * (256 * slot + $urandom % 256);
            ring_beats[slot] = 1;
            ring_data[slot]  = random_beat();
          end else begin
            first = $urandom % RING_READ_LINES;
            ring_beats[slot] = 1 + $urandom % 16;
            if ((first % 64) + ring_beats[slot] > 64)
              first = first - (first % 64) + 64 - ring_beats[slot];
            ring_addr[slot] = RING_READ_BASE + 64 * (RING_READ_LINES * slot + first);
          end
          ring_kind[slot] = ring_is_write[slot] ? 2 : $urandom % 2;
          ring_req_valid <= 1'b1;
          ring_req_write <= ring_is_write[slot];
          ring_req_ctx   <= 4'(slot + RING_CTX_BASE);
          ring_req_kind  <= 2'(ring_kind[slot]);
          ring_req_addr  <= ring_addr[slot];
          ring_req_beats <= 5'(ring_beats[slot]);
          ring_req_wdata <= ring_data[slot];
        end
      end
    end
  end

  always @(posedge clk) begin
    integer slot;
    logic [511:0] expect_beat;
    if (rst_n && ring_rsp_valid) begin
      slot = ring_rsp_ctx - RING_CTX_BASE;
      if (slot < 0 || slot >= RING_CTXS || !ring_open[slot]) begin
        fail($sformatf("ring response for context %0d", ring_rsp_ctx));
      end else begin
        if (ring_rsp_err) fail("ring response with an error");
        if (ring_is_write[slot]) begin
          if (!ring_rsp_last || ring_rsp_kind != 2'd2) fail("record response");
          u_mem.read_beat(ring_addr[slot], expect_beat);
          if (expect_beat !== ring_data[slot]) fail("completion record not in memory");
        end else begin
          u_mem.read_beat(ring_addr[slot] + 64 * ring_got[slot], expect_beat);
          if (ring_rsp_data !== expect_beat)
            fail($sformatf("ring read data, beat %0d", ring_got[slot]));
          if (ring_rsp_last != (ring_got[slot] == ring_beats[slot] - 1)) fail("ring last beat");
        end
        ring_got[slot] = ring_got[slot] + 1;
        if (ring_rsp_kind != 2'(ring_kind[slot])) fail("ring response kind");
        if (ring_rsp_last) begin
          ring_open[slot] = 0;
          ring_done = ring_done + 1;
          ring_done_ctx[slot] = ring_done_ctx[slot] + 1;
        end
      end
    end
  end

  function automatic bit ring_busy();
    ring_busy = 0;
    for (int s = 0; s < RING_CTXS; s++) if (ring_open[s]) ring_busy = 1;
  endfunction

  // Ring reads go on ID 32 + 16 kind + context and records on write ID 32 + context.
  task automatic check_ring_id(input logic [5:0] id, input bit write);
    integer slot;
    integer kind;
    slot = (id - 32) % 16 - RING_CTX_BASE;
    kind = (id - 32) / 16;
    if (slot < 0 || slot >= RING_CTXS || !ring_open[slot] || ring_is_write[slot] != write ||
        (write ? kind != 0 : kind != ring_kind[slot]))
      fail($sformatf("ring %s on ID %0d", write ? "write" : "read", id));
  endtask

  // ===============================================================================================
  // BUS MONITOR
  // ===============================================================================================
  // Bursts are charged to contexts by address, so the kill checks can see what is in flight.
  integer rd_ctx_q[64][8];
  integer rd_q_head[64];
  integer rd_q_tail[64];
  integer wr_ctx_q[64][8];
  integer wr_q_head[64];
  integer wr_q_tail[64];
  integer out_rd[NO_CTX+1];
  integer out_wr[NO_CTX+1];
  integer issued_after_kill = 0;
  integer r_held = 0;
  integer b_held = 0;
  integer watch_ctx = -1;
  logic [47:0] forbid_lo = '1;
  logic [47:0] forbid_hi = '0;

  task automatic clear_monitor();
    for (int id = 0; id < 64; id++) begin
      rd_q_head[id] = 0;
      rd_q_tail[id] = 0;
      wr_q_head[id] = 0;
      wr_q_tail[id] = 0;
    end
    for (int c = 0; c <= NO_CTX; c++) begin
      out_rd[c] = 0;
      out_wr[c] = 0;
    end
  endtask

  always @(posedge clk) begin
    integer ctx;
    if (rst_n) begin
      // read data and write responses must be taken on the cycle they are offered
      if (rvalid && !rready) r_held++;
      if (bvalid && !bready) b_held++;

      if (arvalid && arready) begin
        ctx = ctx_of_addr(araddr);
        if ((arid >= 32) != (ctx == NO_CTX))
          fail($sformatf("read burst at %h on ID %0d", araddr, arid));
        if (arid >= 32) check_ring_id(arid, 0);
        rd_ctx_q[arid][rd_q_tail[arid]%8] = ctx;
        rd_q_tail[arid]++;
        out_rd[ctx]++;
        if (ctx == watch_ctx) issued_after_kill++;
      end
      if (rvalid && rready && rlast) begin
        if (rd_q_head[rid] == rd_q_tail[rid]) fail("read data on an idle ID");
        else begin
          out_rd[rd_ctx_q[rid][rd_q_head[rid]%8]]--;
          rd_q_head[rid]++;
        end
      end
      if (awvalid && awready) begin
        ctx = ctx_of_addr(awaddr);
        if ((awid >= 32) != (ctx == NO_CTX))
          fail($sformatf("write burst at %h on ID %0d", awaddr, awid));
        if (awid >= 32) check_ring_id(awid, 1);
        if (awaddr + 64 * awlen >= forbid_lo && awaddr <= forbid_hi)
          fail($sformatf("write burst at %h covers a poisoned row", awaddr));
        wr_ctx_q[awid][wr_q_tail[awid]%8] = ctx;
        wr_q_tail[awid]++;
        out_wr[ctx]++;
        if (ctx == watch_ctx) issued_after_kill++;
      end
      for (int c = 0; c < NO_CTX; c++) begin
        if ((out_rd[c] != 0 || out_wr[c] != 0) && !ctx_bursts[c])
          fail($sformatf("context %0d has bursts in flight and no burst status", c));
      end
      if (bvalid && bready) begin
        if (wr_q_head[bid] == wr_q_tail[bid]) fail("write response on an idle ID");
        else begin
          out_wr[wr_ctx_q[bid][wr_q_head[bid]%8]]--;
          wr_q_head[bid]++;
        end
      end
    end
  end

  // ===============================================================================================
  // TEST TASKS
  // ===============================================================================================
  integer next_tag = 0;

  task automatic wait_cycles(input integer count);
    repeat (count) @(posedge clk);
  endtask

  // Describe an operation and fill its source with random words.
  task automatic make_op(input integer tag, input integer kind, input integer ctx,
                         input integer cnt, input integer logn, input integer misalign,
                         input integer expect_status);
    logic [47:0] base;
    integer words;
    logic [31:0] value;
    words = 1 << logn;
    op_active[tag] = 1;
    op_kind[tag] = kind;
    op_ctx[tag] = ctx;
    op_cnt[tag] = cnt;
    op_logn[tag] = logn;
    op_done[tag] = 0;
    op_status[tag] = -1;
    op_expect[tag] = expect_status;
    op_xlt_err[tag] = 0;
    base = OP_BASE + tag * OP_REGION;
    op_addr[tag] = base + (misalign ? 64 * (1 + $urandom % 63) : 0);
    op_stride[tag] = 4 * words + (misalign ? 64 * ($urandom % 8) : 0);
    alloc_pages(tag);
    for (int limb = 0; limb <= cnt; limb++) begin
      for (int w = 0; w < words; w++) begin
        value = $urandom % 32'h7fff_ffff;
        if (kind == KIND_LOAD)
          u_mem.write_word(op_addr[tag] + limb * op_stride[tag] + 4 * w, value);
        else spm_mem[word_index(tag, limb, w)] = lane_word(value);
      end
    end
  endtask

  task automatic issue(input integer tag);
    issue_queue[issue_tail%64] = tag;
    issue_tail = issue_tail + 1;
  endtask

  task automatic wait_done(input integer tag);
    integer start;
    start = cycle;
    while (!op_done[tag] && cycle - start < 100000) @(posedge clk);
    if (!op_done[tag]) fail($sformatf("tag %0d never completed", tag));
  endtask

  // Check the status and, for a clean operation, every word it moved.
  task automatic check_op(input integer tag);
    logic [31:0] host;
    logic [LANE_W-1:0] word;
    integer bad;
    wait_done(tag);
    if (op_expect[tag] != ANY_STATUS && op_status[tag] != op_expect[tag])
      fail($sformatf(
           "tag %0d (%s) completed with status %0d, expected %0d",
           tag,
           op_kind[tag] == KIND_STORE ? "store" : "load",
           op_status[tag],
           op_expect[tag]
           ));
    if (op_status[tag] == `LMF_ST_CLEAN) begin
      bad = 0;
      for (int limb = 0; limb <= op_cnt[tag]; limb++) begin
        for (int w = 0; w < (1 << op_logn[tag]); w++) begin
          u_mem.read_word(op_addr[tag] + limb * op_stride[tag] + 4 * w, host);
          word = spm_mem[word_index(tag, limb, w)];
          if (word !== lane_word(host) && bad < 4) begin
            bad++;
            fail($sformatf(
                 "tag %0d limb %0d word %0d: host %h, scratchpad %h", tag, limb, w, host, word));
          end
        end
      end
    end
    free_pages(tag);
    op_active[tag] = 0;
  endtask

  task automatic wait_idle();
    integer start;
    start = cycle;
    while (!(dma_idle && issue_head == issue_tail && !iss_valid) && cycle - start < 100000)
      @(posedge clk);
    if (!dma_idle) fail("DMA never went idle");
  endtask

  task automatic wait_ring_quiet();
    integer start;
    ring_enable = 0;
    start = cycle;
    while ((ring_busy() || ring_req_valid) && cycle - start < 20000) @(posedge clk);
  endtask

  // The acknowledge does not wait for bursts on the bus, and those left are shown in ctx_bursts
  // until they drain.
  integer kill_ack_cycles;

  task automatic kill(input integer ctx);
    integer start;
    @(posedge clk);
    kill_valid <= 1'b1;
    kill_ctx   <= 4'(ctx);
    watch_ctx = ctx;
    issued_after_kill = 0;
    start = cycle;
    @(posedge clk);
    while (!kill_ack && cycle - start < 50000) begin
      @(posedge clk);
    end
    kill_ack_cycles = cycle - start;
    if (!kill_ack) fail("kill never acknowledged");
    if ((out_rd[ctx] != 0 || out_wr[ctx] != 0) && !ctx_bursts[ctx])
      fail($sformatf(
           "kill acknowledged with %0d reads and %0d writes of context %0d in flight, no status",
           out_rd[ctx],
           out_wr[ctx],
           ctx
           ));
    if (issued_after_kill > 12)
      fail($sformatf("%0d bursts of a killed context issued after the kill", issued_after_kill));
    spm_kill_guard_ctx   = ctx;
    spm_kill_guard_cycle = cycle;
    kill_valid <= 1'b0;
    watch_ctx = -1;
    @(posedge clk);
  endtask

  function automatic logic [63:0] page_write_after(input integer tag, input integer when);
    page_write_after = 0;
    for (int limb = 0; limb <= op_cnt[tag]; limb++)
    for (int index = 0; index < limb_pages(op_logn[tag]); index++)
    if (spm_written[op_pages[tag][limb][index]] > when) page_write_after = 1;
  endfunction

  // ===============================================================================================
  // SEQUENCE
  // ===============================================================================================
  integer tag_a, tag_b, tag_c, tag_d;
  integer tags[16];
  integer kill_cycle;
  integer seed = 20261;

  initial begin
    seed = $urandom(seed);
    for (int tag = 0; tag < TAGS; tag++) begin
      op_active[tag] = 0;
      op_done[tag] = 0;
      op_xlt_err[tag] = 0;
    end
    for (int page = 0; page < PAGES; page++) begin
      page_used[page]   = 0;
      spm_written[page] = 0;
    end
    for (int i = 0; i < PAGES * 4 * LANES; i++) spm_mem[i] = '0;
    for (int beat = 0; beat < 2048; beat++) u_mem.write_beat(64 * beat, random_beat());
    clear_monitor();

    rst_n = 1'b0;
    wait_cycles(5);
    @(posedge clk);
    rst_n <= 1'b1;
    wait_cycles(2);

    // ---- one load and one store, aligned, fixed latency
    u_mem.set_latency(10, 10);
    make_op(0, KIND_LOAD, 1, 0, 10, 0, `LMF_ST_CLEAN);
    issue(0);
    check_op(0);
    make_op(1, KIND_STORE, 1, 0, 10, 0, `LMF_ST_CLEAN);
    issue(1);
    check_op(1);
    wait_idle();
    $display("tb_dma: single load and store done at cycle %0d", cycle);

    // ---- gather and scatter runs with random latency, backpressure, out-of-order data and ring
    u_mem.set_latency(5, 120);
    u_mem.set_backpressure(80, 80, 80, 85, 70);
    u_mem.set_interleave(1);
    ring_enable = 1;
    for (int i = 0; i < 14; i++) begin
      tags[i] = 2 + i;
      make_op(tags[i], (i % 3 == 1) ? KIND_STORE : ($urandom % 2), i % 8, $urandom % 4,
              10 + $urandom % 3, 1, `LMF_ST_CLEAN);
      issue(tags[i]);
    end
    for (int i = 0; i < 14; i++) check_op(tags[i]);
    wait_ring_quiet();
    wait_idle();
    $display("tb_dma: %0d gather and scatter operations and %0d ring requests done at cycle %0d",
             14, ring_done, cycle);
    if (ring_done < 10) fail("too little ring traffic");

    // ---- error responses charged to the owning contexts
    u_mem.set_interleave(0);
    make_op(0, KIND_LOAD, 1, 1, 11, 1, `LMF_ST_BUSERR);
    make_op(1, KIND_LOAD, 2, 1, 11, 1, `LMF_ST_CLEAN);
    make_op(2, KIND_STORE, 3, 1, 11, 1, `LMF_ST_BUSERR);
    make_op(3, KIND_STORE, 4, 1, 11, 1, `LMF_ST_CLEAN);
    make_op(4, KIND_LOAD, 5, 0, 10, 0, `LMF_ST_BUSERR);
    u_mem.inject_range_error(0, op_addr[0] + op_stride[0] + 2048, op_addr[0] + op_stride[0] + 2048,
                             `LMF_AXI_RESP_SLVERR, 1, 0);
    u_mem.inject_range_error(1, op_addr[2] + 1024, op_addr[2] + 1024, `LMF_AXI_RESP_SLVERR, 0, 1);
    u_mem.inject_range_error(2, op_addr[4] + 3072, op_addr[4] + 3072, `LMF_AXI_RESP_DECERR, 1, 0);
    ring_enable = 1;
    for (int tag = 0; tag < 5; tag++) issue(tag);
    for (int tag = 0; tag < 5; tag++) check_op(tag);
    wait_ring_quiet();
    wait_idle();
    u_mem.clear_errors();
    $display("tb_dma: error responses done at cycle %0d", cycle);

    // ---- a store that meets a poisoned word issues no burst for that row
    make_op(5, KIND_STORE, 6, 1, 11, 0, `LMF_ST_UNCORR);
    spm_mem[word_index(5, 1, 700)][39] = 1'b1;
    spm_mem[word_index(5, 1, 700)][32] = !spm_mem[word_index(5, 1, 700)][32];
    forbid_lo = op_addr[5] + op_stride[5] + 4 * ((700 / LANES) * LANES);
    forbid_hi = forbid_lo + 4 * LANES - 1;
    issue(5);
    check_op(5);
    forbid_lo = '1;
    forbid_hi = '0;
    wait_idle();
    $display("tb_dma: poisoned store done at cycle %0d", cycle);

    // ---- the same word with its poison bit lost after the scratchpad read
    make_op(5, KIND_STORE, 6, 1, 11, 0, `LMF_ST_RESIDUE);
    spm_mem[word_index(5, 1, 700)][32] = !spm_mem[word_index(5, 1, 700)][32];
    forbid_lo = op_addr[5] + op_stride[5] + 4 * ((700 / LANES) * LANES);
    forbid_hi = forbid_lo + 4 * LANES - 1;
    issue(5);
    check_op(5);
    forbid_lo = '1;
    forbid_hi = '0;
    wait_idle();
    $display("tb_dma: store with a lost poison bit done at cycle %0d", cycle);

    // ---- kill with reads and writes in flight, slow write responses
    u_mem.set_latency(150, 400);
    u_mem.set_backpressure(90, 90, 90, 90, 25);
    make_op(6, KIND_LOAD, 7, 3, 12, 1, `LMF_ST_ABORTED);
    make_op(7, KIND_STORE, 7, 3, 12, 1, `LMF_ST_ABORTED);
    make_op(8, KIND_STORE, 8, 1, 11, 1, `LMF_ST_CLEAN);
    make_op(9, KIND_LOAD, 8, 1, 11, 1, `LMF_ST_CLEAN);
    make_op(10, KIND_STORE, 7, 0, 10, 0, ANY_STATUS);
    ring_enable = 1;
    issue(7);
    issue(8);
    issue(6);
    issue(9);
    issue(10);
    wait_cycles(600);
    if (op_done[6] || op_done[7]) fail("operations of the killed context ended before the kill");
    kill_cycle = cycle;
    kill(7);
    if (page_write_after(6, kill_cycle + 16)) fail("late read data of a killed load was written");
    for (int tag = 6; tag <= 10; tag++) check_op(tag);
    wait_ring_quiet();
    wait_idle();
    if (page_write_after(6, kill_cycle + 16)) fail("late read data of a killed load was written");
    if (ctx_bursts != 16'd0) fail("burst status left set with the DMA idle");
    $display("tb_dma: kill done at cycle %0d", cycle);

    // ---- kill while memory holds the context's reads for 6,000 cycles
    u_mem.set_latency(6000, 6000);
    u_mem.set_backpressure(100, 100, 100, 100, 100);
    make_op(12, KIND_LOAD, 3, 0, 10, 0, `LMF_ST_ABORTED);
    issue(12);
    while (out_rd[3] < 4 && cycle < 1000000) @(posedge clk);
    u_mem.set_latency(5, 40);
    kill_cycle = cycle;
    kill(3);
    if (kill_ack_cycles > 200)
      fail($sformatf("kill of held reads acknowledged after %0d cycles", kill_ack_cycles));
    if (!op_done[12]) fail("held load not completed at the acknowledge");
    check_op(12);
    if (out_rd[3] != 4) fail("held reads returned early");
    make_op(13, KIND_LOAD, 4, 1, 11, 1, `LMF_ST_CLEAN);
    make_op(14, KIND_STORE, 5, 0, 11, 0, `LMF_ST_CLEAN);
    issue(13);
    issue(14);
    check_op(13);
    check_op(14);
    if (out_rd[3] == 0) fail("other contexts waited for the held reads");
    if (!ctx_bursts[3]) fail("burst status of the killed context cleared with reads held");
    while (out_rd[3] != 0 && cycle < 1000000) @(posedge clk);
    wait_cycles(4);
    if (ctx_bursts[3]) fail("burst status of the killed context still set after its reads");
    wait_idle();
    $display("tb_dma: kill with reads held %0d cycles acknowledged in %0d cycles, done at cycle %0d",
             6000, kill_ack_cycles, cycle);

    // ---- four killed loads with their first reads held, then other contexts at once
    // Each load keeps one read held by memory and one held burst also carries an error. The
    // operation table must take new work as soon as the kills complete, and the late beats and
    // error of the dead bursts must not reach the operations that reuse the entries.
    u_mem.set_latency(10, 10);
    u_mem.set_backpressure(100, 100, 100, 100, 100);
    for (int i = 0; i < 4; i++) begin
      make_op(16 + i, KIND_LOAD, i, 0, 10, 0, `LMF_ST_ABORTED);
      u_mem.hold_range(i, op_addr[16+i], op_addr[16+i] + 63, 3000);
      issue(16 + i);
    end
    u_mem.inject_range_error(0, op_addr[18], op_addr[18], `LMF_AXI_RESP_SLVERR, 1, 0);
    wait_cycles(300);
    for (int c = 0; c < 4; c++)
      if (out_rd[c] != 1) fail($sformatf("context %0d has %0d reads out, expected 1 held", c, out_rd[c]));
    rd_err_pulses = 0;
    kill_cycle = cycle;
    for (int c = 0; c < 4; c++) kill(c);
    for (int i = 0; i < 4; i++) begin
      if (!op_done[16+i] || op_status[16+i] != `LMF_ST_ABORTED)
        fail($sformatf("killed load of context %0d not completed as aborted", i));
    end
    tag_a = cycle;
    make_op(20, KIND_LOAD, 5, 0, 10, 0, `LMF_ST_CLEAN);
    issue(20);
    check_op(20);
    tag_b = cycle - tag_a;
    if (tag_b > 400)
      fail($sformatf("load of another context took %0d cycles behind four killed loads", tag_b));
    if (out_rd[0] + out_rd[1] + out_rd[2] + out_rd[3] != 4) fail("held reads returned early");
    for (int c = 0; c < 4; c++) if (!ctx_bursts[c]) fail("burst status of a killed context cleared");

    // Loads and stores of other contexts run while the held reads return into reused entries.
    tag_c = 0;
    while ((out_rd[0] + out_rd[1] + out_rd[2] + out_rd[3] != 0 || tag_c < 8) && cycle < 1000000) begin
      for (int i = 0; i < 4; i++) begin
        make_op(21 + i, (i % 2) ? KIND_STORE : KIND_LOAD, 5 + i, 0, 10, 1, `LMF_ST_CLEAN);
        issue(21 + i);
      end
      for (int i = 0; i < 4; i++) check_op(21 + i);
      tag_c++;
    end
    wait_idle();
    if (page_write_after(16, kill_cycle) || page_write_after(17, kill_cycle) ||
        page_write_after(18, kill_cycle) || page_write_after(19, kill_cycle))
      fail("read data of a dead burst was written to the scratchpad");
    for (int i = 0; i < 4; i++) check_op(16 + i);
    if (rd_err_pulses != 1)
      fail($sformatf("%0d error pulses for one held read with an error, expected 1", rd_err_pulses));
    if (ctx_bursts != 16'd0) fail("burst status left set with the DMA idle");
    u_mem.clear_errors();
    for (int i = 0; i < 4; i++) u_mem.clear_hold(i);
    $display("tb_dma: next load %0d cycles after four kills with reads held, %0d rounds beside the held reads, done at cycle %0d",
             tag_b, tag_c, cycle);

    // ---- error pulses count bursts, not operations
    // One limb at N = 1,024 is four bursts. The second and fourth read bursts of a load, and two
    // write bursts of a store, are answered with an error. Memory answers late, so that every
    // burst is out before the first error stops the operation.
    u_mem.set_latency(200, 200);
    rd_err_pulses = 0;
    wr_err_pulses = 0;
    make_op(24, KIND_LOAD, 6, 0, 10, 0, `LMF_ST_BUSERR);
    make_op(25, KIND_STORE, 7, 0, 10, 0, `LMF_ST_BUSERR);
    u_mem.inject_range_error(0, op_addr[24] + 1024, op_addr[24] + 1024, `LMF_AXI_RESP_SLVERR, 1, 0);
    u_mem.inject_range_error(1, op_addr[24] + 3072, op_addr[24] + 3072, `LMF_AXI_RESP_SLVERR, 1, 0);
    u_mem.inject_range_error(2, op_addr[25], op_addr[25], `LMF_AXI_RESP_SLVERR, 0, 1);
    u_mem.inject_range_error(3, op_addr[25] + 2048, op_addr[25] + 2048, `LMF_AXI_RESP_DECERR, 0, 1);
    issue(24);
    issue(25);
    check_op(24);
    check_op(25);
    wait_idle();
    u_mem.clear_errors();
    if (rd_err_pulses != 2) fail($sformatf("%0d read error pulses for two bursts, expected 2", rd_err_pulses));
    if (wr_err_pulses != 2) fail($sformatf("%0d write error pulses for two bursts, expected 2", wr_err_pulses));
    $display("tb_dma: %0d read and %0d write error pulses done at cycle %0d", rd_err_pulses,
             wr_err_pulses, cycle);

    // ---- translation error
    u_mem.set_latency(5, 40);
    u_mem.set_backpressure(100, 100, 100, 100, 100);
    make_op(11, KIND_LOAD, 9, 1, 11, 0, `LMF_ST_UNCORR);
    op_xlt_err[11] = 1;
    issue(11);
    check_op(11);
    wait_idle();

    // ---- reset in mid-traffic, then an operation in the first cycle after reset
    u_mem.set_latency(20, 200);
    u_mem.set_backpressure(85, 85, 85, 85, 60);
    ring_enable = 1;
    for (int i = 0; i < 4; i++) begin
      make_op(12 + i, i % 2, i, 2, 12, 1, ANY_STATUS);
      issue(12 + i);
    end
    wait_cycles(700);
    make_op(20, KIND_LOAD, 3, 1, 11, 1, `LMF_ST_CLEAN);
    preload_tag = 20;
    rst_n <= 1'b0;
    ring_enable = 0;
    wait_cycles(4);
    rst_n <= 1'b1;
    @(posedge clk);
    preload_tag = -1;
    if (!iss_valid) fail("preloaded operation not on the port after reset");
    for (int i = 0; i < 4; i++) begin
      free_pages(12 + i);
      op_active[12+i] = 0;
    end
    clear_monitor();
    ring_enable = 1;
    check_op(20);
    wait_ring_quiet();
    wait_idle();
    $display("tb_dma: reset in mid-traffic done at cycle %0d", cycle);

    // ---- loads and stores together with ring traffic while the scratchpad write port is slow
    u_mem.set_latency(8, 8);
    u_mem.set_backpressure(100, 100, 100, 100, 100);
    spm_wr_ready_pct = 10;
    r_held = 0;
    b_held = 0;
    ring_enable = 1;
    for (int i = 0; i < 8; i++) begin
      tags[i] = 2 + i;
      make_op(tags[i], i % 2, i, 1, 11, i / 4, `LMF_ST_CLEAN);
      issue(tags[i]);
    end
    for (int i = 0; i < 8; i++) check_op(tags[i]);
    wait_ring_quiet();
    wait_idle();
    spm_wr_ready_pct = 75;
    if (r_held != 0) fail($sformatf("read data held off for %0d cycles", r_held));
    if (b_held != 0) fail($sformatf("write responses held off for %0d cycles", b_held));
    $display("tb_dma: loads and stores behind a slow scratchpad write port done at cycle %0d",
             cycle);

    // ---- ring reads of four contexts held by memory, records and reads of two more
    // Each of the four held contexts keeps one read on the bus for 4,000 cycles. The other two
    // must keep finishing ring requests, reads and records, meanwhile.
    u_mem.set_latency(5, 40);
    u_mem.set_backpressure(100, 100, 100, 100, 100);
    for (int s = 0; s < 4; s++)
      u_mem.hold_range(s, RING_READ_BASE + 64 * RING_READ_LINES * s,
                       RING_READ_BASE + 64 * RING_READ_LINES * (s + 1) - 1, 4000);
    tag_a = cycle;
    ring_enable = 1;
    tag_c = 0;
    while (tag_c < 4 && cycle - tag_a < 3000) begin
      @(posedge clk);
      tag_c = 0;
      for (int s = 0; s < 4; s++) if (ring_open[s] && !ring_is_write[s]) tag_c++;
    end
    if (tag_c != 4) fail("ring reads of four contexts not all held");
    tag_b = ring_done_ctx[4] + ring_done_ctx[5];
    tag_a = cycle;
    wait_cycles(1000);
    for (int s = 0; s < 4; s++) if (!ring_open[s]) fail("held ring read returned early");
    tag_b = ring_done_ctx[4] + ring_done_ctx[5] - tag_b;
    if (tag_b < 20)
      fail($sformatf("%0d ring requests of other contexts in 1,000 cycles beside four held reads",
                     tag_b));
    wait_ring_quiet();
    wait_idle();
    for (int s = 0; s < 4; s++) u_mem.clear_hold(s);
    $display("tb_dma: %0d ring requests of two contexts in 1,000 cycles beside four held reads, done at cycle %0d",
             tag_b, cycle);

    if (u_mem.protocol_errors != 0) fail("memory model saw protocol errors");
    if (errors == 0)
      $display("PASS tb_dma: %0d cycles, %0d scratchpad rows written", cycle, spm_rows_written);
    else $display("FAIL tb_dma: %0d errors", errors);
    $finish;
  end

endmodule
