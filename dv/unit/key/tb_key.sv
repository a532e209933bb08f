`include "lmf_defs.vh"

module tb_key;

  localparam LANES = 16;
  localparam PAGES = 2048;
  localparam LANE_W = 40;
  localparam ROW_W = LANES * LANE_W;
  localparam WATCHDOG_CYCLES = 300000;
  localparam TAGS = 32;
  localparam MAX_LIMBS = 4;
  localparam MAX_LIMB_PAGES = 64;  // N = 4,096 at 16 lanes
  localparam KEY_BASE = 32'h100000;
  localparam KEY_REGION = 32'h20000;
  localparam TABLE_BASE = 32'h40000;
  localparam TABLE_REGION = 32'h4000;
  localparam ANY_STATUS = 8;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  integer cycle = 0;
  integer errors = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WATCHDOG_CYCLES) begin
      $display("FAIL tb_key: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  task automatic fail(input string message);
    errors = errors + 1;
    if (errors <= 20) $display("FAIL tb_key: %s (cycle %0d)", message, cycle);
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
  wire                                    spm_wr_req_valid;
  reg                                     spm_wr_req_ready = 1'b0;
  wire                                    spm_wr_req_write;
  wire [                 `LMF_BANK_W-1:0] spm_wr_req_bank;
  wire [                 `LMF_PAGE_W-1:0] spm_wr_req_page;
  wire [                       LANES-1:0] spm_wr_req_wen;
  wire [                       ROW_W-1:0] spm_wr_req_wdata;
  reg                                     spm_wr_err = 1'b0;
  reg                                     tw_req_valid = 1'b0;
  wire                                    tw_req_ready;
  reg  [                             3:0] tw_req_ctx = '0;
  reg  [                            47:0] tw_req_addr = '0;
  reg  [                             7:0] tw_req_beats = '0;
  reg  [                            31:0] tw_req_q = '0;
  reg  [                             4:0] tw_req_logn = '0;
  wire                                    tw_rsp_valid;
  wire                                    tw_rsp_slot;
  wire [                             1:0] tw_slot_ready;
  wire [                             1:0] tw_slot_err;
  reg                                     tw_rd_valid = 1'b0;
  reg                                     tw_rd_slot = 1'b0;
  reg  [                             7:0] tw_rd_beat = '0;
  wire [                           511:0] tw_rd_data;
  wire [                        16*7-1:0] tw_rd_res;
  wire                                    tw_rd_uncorr;
  reg                                     tw_release_valid = 1'b0;
  reg                                     tw_release_slot = 1'b0;
  reg  [                  `LMF_CTX_W-1:0] tw_release_ctx = '0;
  reg                                     reg_wr_valid = 1'b0;
  reg  [                            15:0] reg_addr = '0;
  reg  [                            31:0] reg_wdata = '0;
  wire [                            31:0] reg_rdata;
  reg                                     kill_valid = 1'b0;
  reg  [                             3:0] kill_ctx = '0;
  wire                                    kill_ack;
  wire [                            15:0] ctx_bursts;
  wire                                    bus_err;
  wire                                    twid_bus_err;
  wire                                    key_idle;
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

  lmf_key_top #(
      .LANES(LANES)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .iss_valid        (iss_valid),
      .iss_ready        (iss_ready),
      .iss_uop          (iss_uop),
      .iss_tag          (iss_tag),
      .iss_retry        (1'b0),
      .cpl_valid        (cpl_valid),
      .cpl_tag          (cpl_tag),
      .cpl_status       (cpl_status),
      .xlt_req_valid    (xlt_req_valid),
      .xlt_req_ready    (xlt_req_ready),
      .xlt_req_tag      (xlt_req_tag),
      .xlt_req_opnd     (xlt_req_opnd),
      .xlt_req_limb     (xlt_req_limb),
      .xlt_req_block    (xlt_req_block),
      .xlt_rsp_valid    (xlt_rsp_valid),
      .xlt_rsp_pages    (xlt_rsp_pages),
      .xlt_rsp_err      (xlt_rsp_err),
      .spm_wr_req_valid (spm_wr_req_valid),
      .spm_wr_req_ready (spm_wr_req_ready),
      .spm_wr_req_write (spm_wr_req_write),
      .spm_wr_req_bank  (spm_wr_req_bank),
      .spm_wr_req_page  (spm_wr_req_page),
      .spm_wr_req_wen   (spm_wr_req_wen),
      .spm_wr_req_wdata (spm_wr_req_wdata),
      .spm_wr_err       (spm_wr_err),
      .tw_req_valid     (tw_req_valid),
      .tw_req_ready     (tw_req_ready),
      .tw_req_ctx       (tw_req_ctx),
      .tw_req_addr      (tw_req_addr),
      .tw_req_beats     (tw_req_beats),
      .tw_req_q         (tw_req_q),
      .tw_req_logn      (tw_req_logn),
      .tw_rsp_valid     (tw_rsp_valid),
      .tw_rsp_slot      (tw_rsp_slot),
      .tw_slot_ready    (tw_slot_ready),
      .tw_slot_err      (tw_slot_err),
      .tw_rd_valid      (tw_rd_valid),
      .tw_rd_slot       (tw_rd_slot),
      .tw_rd_beat       (tw_rd_beat),
      .tw_rd_data       (tw_rd_data),
      .tw_rd_res        (tw_rd_res),
      .tw_rd_uncorr     (tw_rd_uncorr),
      .tw_release_valid (tw_release_valid),
      .tw_release_slot  (tw_release_slot),
      .tw_release_ctx   (tw_release_ctx),
      .reg_wr_valid     (reg_wr_valid),
      .reg_rd_valid     (1'b0),
      .reg_addr         (reg_addr),
      .reg_wdata        (reg_wdata),
      .reg_rdata        (reg_rdata),
      .m_axi_key_arvalid(arvalid),
      .m_axi_key_arready(arready),
      .m_axi_key_arid   (arid),
      .m_axi_key_araddr (araddr),
      .m_axi_key_arlen  (arlen),
      .m_axi_key_arsize (arsize),
      .m_axi_key_arburst(arburst),
      .m_axi_key_arcache(arcache),
      .m_axi_key_arprot (arprot),
      .m_axi_key_rvalid (rvalid),
      .m_axi_key_rready (rready),
      .m_axi_key_rid    (rid),
      .m_axi_key_rdata  (rdata),
      .m_axi_key_rresp  (rresp),
      .m_axi_key_rlast  (rlast),
      .kill_valid       (kill_valid),
      .kill_ctx         (kill_ctx),
      .kill_ack         (kill_ack),
      .ctx_bursts       (ctx_bursts),
      .twid_bus_err     (twid_bus_err),
      .bus_err          (bus_err),
      .key_idle         (key_idle)
  );

  // Error pulses of key and table bursts, one per burst answered with an error
  integer err_pulses = 0;
  integer table_err_pulses = 0;

  always @(posedge clk) begin
    if (rst_n && bus_err) err_pulses = err_pulses + 1;
    if (rst_n && twid_bus_err) table_err_pulses = table_err_pulses + 1;
  end

  lmf_axi_key_model #(
      .MEM_BYTES   (64'd8388608),
      .NAME        ("key"),
      .SEED        (23),
      .EXPECT_CACHE(3),
      .EXPECT_PROT (0),
      .FULL_BEATS  (1)
  ) u_key (
      .clk          (clk),
      .rst_n        (rst_n),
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
  // KEY LOAD OPERATIONS
  // ===============================================================================================
  integer              op_active  [         TAGS];
  integer              op_ctx     [         TAGS];
  integer              op_cnt     [         TAGS];
  integer              op_logn    [         TAGS];
  logic   [      47:0] op_addr    [         TAGS];
  logic   [      31:0] op_stride  [         TAGS];
  integer              op_expect  [         TAGS];
  integer              op_done    [         TAGS];
  integer              op_status  [         TAGS];
  integer              op_pages   [         TAGS] [MAX_LIMBS][MAX_LIMB_PAGES];
  reg                  page_used  [        PAGES];
  logic   [LANE_W-1:0] spm_mem    [PAGES*4*LANES];
  integer              spm_written[        PAGES];

  function automatic integer limb_pages(input integer logn);
    limb_pages = (1 << logn) / (4 * LANES);
  endfunction

  function automatic logic [47:0] op_end(input integer tag);
    op_end = op_addr[tag] + op_cnt[tag] * op_stride[tag] + 4 * (1 << op_logn[tag]);
  endfunction

  function automatic integer spm_index(input integer page, input integer bank, input integer lane);
    spm_index = (page * 4 + bank) * LANES + lane;
  endfunction

  function automatic logic [LANE_W-1:0] lane_word(input logic [31:0] data);
    lane_word = {1'b0, 7'(data % 127), data};
  endfunction

  function automatic integer word_index(input integer tag, input integer limb, input integer w);
    integer row;
    row = w / LANES;
    word_index = spm_index(op_pages[tag][limb][row/4], row % 4, w % LANES);
  endfunction

  function automatic logic [511:0] random_beat();
    logic [511:0] beat;
    for (int w = 0; w < 16; w++) beat[w*32+:32] = $urandom % 32'h7fff_ffff;
    random_beat = beat;
  endfunction

  // ISSUE
  integer issue_queue[64];
  integer issue_head = 0;
  integer issue_tail = 0;
  integer preload_tag = -1;

  function automatic logic [`LMF_UOP_W-1:0] make_uop(input integer tag);
    logic [`LMF_UOP_W-1:0] uop;
    uop = '0;
    `LMF_UOP_CTX(uop) = op_ctx[tag][3:0];
    `LMF_UOP_OP(uop) = `LMF_OP_KEY_LOAD;
    `LMF_UOP_CNT(uop) = op_cnt[tag][2:0];
    `LMF_UOP_LOGN(uop) = op_logn[tag][4:0];
    `LMF_UOP_DST(uop) = 8'(tag);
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

  // TRANSLATION MODEL
  integer xlt_tag_q[16];
  integer xlt_limb_q[16];
  integer xlt_block_q[16];
  integer xlt_due_q[16];
  integer xlt_head = 0;
  integer xlt_tail = 0;

  always @(posedge clk) begin
    integer tag;
    integer index;
    if (!rst_n) begin
      xlt_head = 0;
      xlt_tail = 0;
      xlt_req_ready <= 1'b0;
      xlt_rsp_valid <= 1'b0;
    end else begin
      xlt_rsp_valid <= 1'b0;
      if (xlt_req_valid && xlt_req_ready) begin
        if (xlt_req_opnd != `LMF_OPND_DST) fail("key load translated a source");
        xlt_tag_q[xlt_tail%16]   = xlt_req_tag;
        xlt_limb_q[xlt_tail%16]  = xlt_req_limb;
        xlt_block_q[xlt_tail%16] = xlt_req_block;
        xlt_due_q[xlt_tail%16]   = cycle + 1 + ($urandom % 5);
        if (xlt_tail != xlt_head && xlt_due_q[xlt_tail%16] <= xlt_due_q[(xlt_tail+15)%16])
          xlt_due_q[xlt_tail%16] = xlt_due_q[(xlt_tail+15)%16] + 1;
        xlt_tail = xlt_tail + 1;
      end
      if (xlt_head != xlt_tail && xlt_due_q[xlt_head%16] <= cycle) begin
        tag = xlt_tag_q[xlt_head%16];
        if (!op_active[tag]) fail($sformatf("translation for idle tag %0d", tag));
        xlt_rsp_valid <= 1'b1;
        xlt_rsp_err   <= 1'b0;
        for (int p = 0; p < 8; p++) begin
          index = xlt_block_q[xlt_head%16] * 8 + p;
          xlt_rsp_pages[p*11+:11] <= (index < limb_pages(
              op_logn[tag]
          )) ? 11'(op_pages[tag][xlt_limb_q[xlt_head%16]][index]) : 11'd0;
        end
        xlt_head = xlt_head + 1;
      end
      xlt_req_ready <= ((xlt_tail - xlt_head) < 12) && (($urandom % 100) < 80);
    end
  end

  // SCRATCHPAD WRITE PORT
  logic [1:0] wr_err_pipe = 2'b00;
  integer spm_ready_pct = 75;
  integer poisoned_rows = 0;

  always @(posedge clk) begin
    logic   mismatch;
    integer page;
    if (!rst_n) begin
      wr_err_pipe      <= 2'b00;
      spm_wr_req_ready <= 1'b0;
      spm_wr_err       <= 1'b0;
    end else begin
      mismatch = 1'b0;
      if (spm_wr_req_valid && spm_wr_req_ready) begin
        if (!spm_wr_req_write) fail("read on the write port");
        if (spm_wr_req_wen != {LANES{1'b1}}) fail("partial row write");
        page = spm_wr_req_page;
        spm_written[page] = cycle;
        if (!page_used[page]) fail($sformatf("write to unallocated page %0d", page));
        for (int lane = 0; lane < LANES; lane++) begin
          if (spm_wr_req_wdata[lane*LANE_W+39]) poisoned_rows++;
          else if (spm_wr_req_wdata[lane*LANE_W+32+:7] != 7'(spm_wr_req_wdata[lane*LANE_W+:32] % 127))
            mismatch = 1'b1;
          spm_mem[spm_index(spm_wr_req_page, spm_wr_req_bank, lane)] =
              spm_wr_req_wdata[lane*LANE_W+:LANE_W];
        end
      end
      wr_err_pipe <= {wr_err_pipe[0], mismatch};
      spm_wr_err <= wr_err_pipe[0];
      spm_wr_req_ready <= ($urandom % 100) < spm_ready_pct;
    end
  end

  // BUS MONITOR: key bursts per context, table bursts per table region
  integer rd_ctx_q[64][8];
  integer rd_q_head[64];
  integer rd_q_tail[64];
  integer out_key[17];
  integer table_bursts = 0;
  integer watch_ctx = -1;
  integer issued_after_kill = 0;

  function automatic integer ctx_of_addr(input logic [47:0] addr);
    ctx_of_addr = 16;
    for (int tag = 0; tag < TAGS; tag++)
    if (op_active[tag] && addr >= op_addr[tag] && addr < op_end(tag)) ctx_of_addr = op_ctx[tag];
  endfunction

  task automatic clear_monitor();
    for (int id = 0; id < 64; id++) begin
      rd_q_head[id] = 0;
      rd_q_tail[id] = 0;
    end
    for (int c = 0; c < 17; c++) out_key[c] = 0;
  endtask

  always @(posedge clk) begin
    integer ctx;
    if (rst_n) begin
      if (arvalid && arready) begin
        if (arid > 31) fail("key master ID above 31");
        ctx = ctx_of_addr(araddr);
        if (araddr >= TABLE_BASE && araddr < KEY_BASE) table_bursts++;
        rd_ctx_q[arid][rd_q_tail[arid]%8] = ctx;
        rd_q_tail[arid]++;
        out_key[ctx]++;
        if (ctx == watch_ctx) issued_after_kill++;
      end
      for (int c = 0; c < 16; c++) begin
        if (out_key[c] != 0 && !ctx_bursts[c])
          fail($sformatf("context %0d has key bursts in flight and no burst status", c));
      end
      if (rvalid && rready && rlast) begin
        if (rd_q_head[rid] == rd_q_tail[rid]) fail("read data on an idle ID");
        else begin
          out_key[rd_ctx_q[rid][rd_q_head[rid]%8]]--;
          rd_q_head[rid]++;
        end
      end
    end
  end

  // rises of the slot ready flags, to see a fill that completes when it should have been dropped
  logic [1:0] ready_last = 2'b00;
  integer ready_rises = 0;

  always @(posedge clk) begin
    ready_last <= tw_slot_ready;
    if (rst_n && (tw_slot_ready & ~ready_last) != 2'b00) ready_rises++;
  end

  // ===============================================================================================
  // TASKS
  // ===============================================================================================
  task automatic wait_cycles(input integer count);
    repeat (count) @(posedge clk);
  endtask

  task automatic make_op(input integer tag, input integer ctx, input integer cnt,
                         input integer logn, input integer misalign, input integer expect_status);
    integer words;
    integer page;
    words = 1 << logn;
    op_active[tag] = 1;
    op_ctx[tag] = ctx;
    op_cnt[tag] = cnt;
    op_logn[tag] = logn;
    op_done[tag] = 0;
    op_status[tag] = -1;
    op_expect[tag] = expect_status;
    op_addr[tag] = KEY_BASE + tag * KEY_REGION + (misalign ? 64 * (1 + $urandom % 63) : 0);
    op_stride[tag] = 4 * words + (misalign ? 64 * ($urandom % 8) : 0);
    for (int limb = 0; limb <= cnt; limb++) begin
      for (int index = 0; index < limb_pages(logn); index++) begin
        page = $urandom % PAGES;
        while (page_used[page]) page = (page + 1) % PAGES;
        page_used[page] = 1;
        op_pages[tag][limb][index] = page;
      end
      for (int w = 0; w < words; w++)
      u_key.write_word(op_addr[tag] + limb * op_stride[tag] + 4 * w, $urandom % 32'h7fff_ffff);
    end
  endtask

  task automatic issue(input integer tag);
    issue_queue[issue_tail%64] = tag;
    issue_tail = issue_tail + 1;
  endtask

  task automatic retire(input integer tag);
    for (int limb = 0; limb <= op_cnt[tag]; limb++)
      for (int index = 0; index < limb_pages(op_logn[tag]); index++)
        page_used[op_pages[tag][limb][index]] = 0;
    op_active[tag] = 0;
  endtask

  task automatic check_op(input integer tag);
    logic [31:0] host;
    integer bad;
    integer start;
    start = cycle;
    while (!op_done[tag] && cycle - start < 100000) @(posedge clk);
    if (!op_done[tag]) fail($sformatf("tag %0d never completed", tag));
    if (op_expect[tag] != ANY_STATUS && op_status[tag] != op_expect[tag])
      fail($sformatf(
           "tag %0d completed with status %0d, expected %0d", tag, op_status[tag], op_expect[tag]));
    if (op_status[tag] == `LMF_ST_CLEAN) begin
      bad = 0;
      for (int limb = 0; limb <= op_cnt[tag]; limb++) begin
        for (int w = 0; w < (1 << op_logn[tag]); w++) begin
          u_key.read_word(op_addr[tag] + limb * op_stride[tag] + 4 * w, host);
          if (spm_mem[word_index(tag, limb, w)] !== lane_word(host) && bad < 4) begin
            bad++;
            fail($sformatf(
                 "tag %0d limb %0d word %0d: key store %h, scratchpad %h",
                 tag,
                 limb,
                 w,
                 host,
                 spm_mem[word_index(
                     tag, limb, w
                 )]
                 ));
          end
        end
      end
    end
    retire(tag);
  endtask

  task automatic wait_idle();
    integer start;
    start = cycle;
    while (!(key_idle && issue_head == issue_tail && !iss_valid) && cycle - start < 100000)
      @(posedge clk);
    if (!key_idle) fail("streamer never went idle");
  endtask

  // TWIDDLE REQUESTS, AS THE NTT UNIT MAKES THEM
  function automatic logic [47:0] table_addr(input integer table_index, input integer offset);
    table_addr = TABLE_BASE + table_index * TABLE_REGION + 64 * offset;
  endfunction

  task automatic fill_table(input logic [47:0] addr, input integer beats);
    for (int beat = 0; beat < beats; beat++) u_key.write_beat(addr + 64 * beat, random_beat());
  endtask

  task automatic tw_request(input integer ctx, input logic [47:0] addr, input integer beats,
                            input logic [31:0] q, input integer logn, output integer slot);
    integer start;
    @(posedge clk);
    tw_req_valid <= 1'b1;
    tw_req_ctx   <= 4'(ctx);
    tw_req_addr  <= addr;
    tw_req_beats <= 8'(beats);
    tw_req_q     <= q;
    tw_req_logn  <= 5'(logn);
    @(posedge clk);
    while (!tw_req_ready) @(posedge clk);
    tw_req_valid <= 1'b0;
    start = cycle;
    while (!tw_rsp_valid && cycle - start < 1000) @(posedge clk);
    if (!tw_rsp_valid) fail("no twiddle response");
    slot = tw_rsp_slot;
  endtask

  task automatic tw_release(input integer slot, input integer ctx);
    @(posedge clk);
    tw_release_valid <= 1'b1;
    tw_release_slot  <= slot[0];
    tw_release_ctx   <= 4'(ctx);
    @(posedge clk);
    tw_release_valid <= 1'b0;
  endtask

  // Wait for the slot to be ready or failed, then read and compare the whole table.
  task automatic tw_wait(input integer slot, output integer failed);
    integer start;
    start = cycle;
    while (!tw_slot_ready[slot] && !tw_slot_err[slot] && cycle - start < 20000) @(posedge clk);
    if (!tw_slot_ready[slot] && !tw_slot_err[slot]) fail($sformatf("slot %0d never ready", slot));
    failed = tw_slot_err[slot];
  endtask

  task automatic tw_check(input integer slot, input logic [47:0] addr, input integer beats,
                          output integer uncorr_seen);
    logic [511:0] expect_beat;
    uncorr_seen = 0;
    for (int beat = 0; beat < beats; beat++) begin
      @(posedge clk);
      tw_rd_valid <= 1'b1;
      tw_rd_slot  <= slot[0];
      tw_rd_beat  <= 8'(beat);
      @(posedge clk);
      tw_rd_valid <= 1'b0;
      @(posedge clk);
      @(negedge clk);
      u_key.read_beat(addr + 64 * beat, expect_beat);
      if (tw_rd_uncorr) uncorr_seen = 1;
      else if (tw_rd_data !== expect_beat) fail($sformatf("slot %0d beat %0d differs", slot, beat));
      for (int word = 0; word < 16; word++) begin
        if (!tw_rd_uncorr && tw_rd_res[word*7+:7] !== 7'(tw_rd_data[word*32+:32] % 127)) begin
          fail($sformatf("slot %0d beat %0d word %0d residue", slot, beat, word));
        end
      end
      // An upset of the read register after the decoder leaves a word that no longer matches the
      // residue the NTT unit checks it against.
      if (beat == 1 && !tw_rd_uncorr) begin
        dut.u_twid.rd_data_reg[3*32+9] = !dut.u_twid.rd_data_reg[3*32+9];
        #1;
        if (tw_rd_res[3*7+:7] === 7'(tw_rd_data[3*32+:32] % 127)) begin
          fail("read register upset keeps a matching residue");
        end
        dut.u_twid.rd_data_reg[3*32+9] = !dut.u_twid.rd_data_reg[3*32+9];
      end
    end
  endtask

  task automatic write_tw_inval();
    @(posedge clk);
    reg_wr_valid <= 1'b1;
    reg_addr     <= 16'h0200;
    reg_wdata    <= 32'd1;
    @(posedge clk);
    reg_wr_valid <= 1'b0;
  endtask

  // The acknowledge does not wait for key bursts on the bus, and those left are shown in
  // ctx_bursts until they drain.
  integer kill_ack_cycles;

  task automatic kill(input integer ctx, input integer release_slot);
    integer start;
    @(posedge clk);
    kill_valid <= 1'b1;
    kill_ctx   <= 4'(ctx);
    watch_ctx = ctx;
    issued_after_kill = 0;
    // the NTT unit aborts the context's operation and releases its slot
    if (release_slot >= 0) tw_release(release_slot, ctx);
    start = cycle;
    while (!kill_ack && cycle - start < 50000) @(posedge clk);
    kill_ack_cycles = cycle - start;
    if (!kill_ack) fail("kill never acknowledged");
    if (out_key[ctx] != 0 && !ctx_bursts[ctx])
      fail($sformatf("kill acknowledged with %0d key bursts in flight, no status", out_key[ctx]));
    if (issued_after_kill > 4)
      fail($sformatf("%0d key bursts issued after the kill", issued_after_kill));
    kill_valid <= 1'b0;
    watch_ctx = -1;
    @(posedge clk);
  endtask

  // Flip two bits of one word in a key buffer beat, just after it has been written. The macro word is
  // read, changed and written whole, because Icarus mishandles a compound assignment to part of a
  // memory word reached by a hierarchical name.
  task automatic corrupt_key_beat(input integer address);
    logic [63:0] word;
    integer row;
    row = address % 128;
    case (address / 128)
      0: word = dut.u_buffers.g_macros.g_bank[0].g_slice[0].g_128x64.u_macro.memory[row];
      1: word = dut.u_buffers.g_macros.g_bank[1].g_slice[0].g_128x64.u_macro.memory[row];
      2: word = dut.u_buffers.g_macros.g_bank[2].g_slice[0].g_128x64.u_macro.memory[row];
      3: word = dut.u_buffers.g_macros.g_bank[3].g_slice[0].g_128x64.u_macro.memory[row];
      4: word = dut.u_buffers.g_macros.g_bank[4].g_slice[0].g_128x64.u_macro.memory[row];
      5: word = dut.u_buffers.g_macros.g_bank[5].g_slice[0].g_128x64.u_macro.memory[row];
      6: word = dut.u_buffers.g_macros.g_bank[6].g_slice[0].g_128x64.u_macro.memory[row];
      default: word = dut.u_buffers.g_macros.g_bank[7].g_slice[0].g_128x64.u_macro.memory[row];
    endcase
    word[1:0] = word[1:0] ^ 2'b11;
    case (address / 128)
      0: dut.u_buffers.g_macros.g_bank[0].g_slice[0].g_128x64.u_macro.memory[row] = word;
      1: dut.u_buffers.g_macros.g_bank[1].g_slice[0].g_128x64.u_macro.memory[row] = word;
      2: dut.u_buffers.g_macros.g_bank[2].g_slice[0].g_128x64.u_macro.memory[row] = word;
      3: dut.u_buffers.g_macros.g_bank[3].g_slice[0].g_128x64.u_macro.memory[row] = word;
      4: dut.u_buffers.g_macros.g_bank[4].g_slice[0].g_128x64.u_macro.memory[row] = word;
      5: dut.u_buffers.g_macros.g_bank[5].g_slice[0].g_128x64.u_macro.memory[row] = word;
      6: dut.u_buffers.g_macros.g_bank[6].g_slice[0].g_128x64.u_macro.memory[row] = word;
      default: dut.u_buffers.g_macros.g_bank[7].g_slice[0].g_128x64.u_macro.memory[row] = word;
    endcase
  endtask

  task automatic corrupt_twiddle_beat(input integer slot, input integer beat);
    logic [255:0] word;
    if (slot == 0)
      word = dut.u_twid.g_slot[0].u_ram.g_macros.g_bank[0].g_slice[0].g_256x256.u_macro.memory[beat];
    else
      word = dut.u_twid.g_slot[1].u_ram.g_macros.g_bank[0].g_slice[0].g_256x256.u_macro.memory[beat];
    word[41:40] = word[41:40] ^ 2'b11;
    if (slot == 0)
      dut.u_twid.g_slot[0].u_ram.g_macros.g_bank[0].g_slice[0].g_256x256.u_macro.memory[beat] = word;
    else
      dut.u_twid.g_slot[1].u_ram.g_macros.g_bank[0].g_slice[0].g_256x256.u_macro.memory[beat] = word;
  endtask

  // ===============================================================================================
  // SEQUENCE
  // ===============================================================================================
  integer seed = 4242;
  integer slot_a, slot_b, slot_c, slot_d;
  integer failed;
  integer uncorr_seen;
  integer bursts_before;
  integer tags[8];
  integer kill_cycles[4];
  integer next_cycles;
  integer rounds;

  function automatic bit written_after(input integer tag, input integer when);
    written_after = 0;
    for (int limb = 0; limb <= op_cnt[tag]; limb++)
    for (int index = 0; index < limb_pages(op_logn[tag]); index++)
    if (spm_written[op_pages[tag][limb][index]] > when) written_after = 1;
  endfunction

  initial begin
    seed = $urandom(seed);
    for (int tag = 0; tag < TAGS; tag++) begin
      op_active[tag] = 0;
      op_done[tag]   = 0;
    end
    for (int page = 0; page < PAGES; page++) begin
      page_used[page]   = 0;
      spm_written[page] = 0;
    end
    for (int i = 0; i < PAGES * 4 * LANES; i++) spm_mem[i] = '0;
    clear_monitor();
    rst_n = 1'b0;
    wait_cycles(5);
    @(posedge clk);
    rst_n <= 1'b1;
    wait_cycles(2);
    if (reg_rdata != 32'd0) fail("register read data not zero");

    // ---- key loads of runs with strides, random latency, backpressure and interleaving
    u_key.set_latency(5, 150);
    u_key.set_backpressure(80, 85);
    u_key.set_interleave(1);
    for (int i = 0; i < 8; i++) begin
      tags[i] = i;
      make_op(i, i % 4, $urandom % 4, 10 + $urandom % 3, i % 2, `LMF_ST_CLEAN);
      issue(i);
    end
    for (int i = 0; i < 8; i++) check_op(i);
    wait_idle();
    $display("tb_key: key loads done at cycle %0d", cycle);

    // ---- twiddle fill, tag hit while bound, miss after the last release
    fill_table(table_addr(0, 3), 160);
    bursts_before = table_bursts;
    tw_request(1, table_addr(0, 3), 160, 32'd12289, 16, slot_a);
    tw_wait(slot_a, failed);
    if (failed) fail("clean fill reported an error");
    tw_check(slot_a, table_addr(0, 3), 160, uncorr_seen);
    if (table_bursts - bursts_before < 11)
      fail("fill of 160 beats across a 4 KB boundary used too few bursts");
    bursts_before = table_bursts;
    tw_request(2, table_addr(0, 3), 160, 32'd12289, 16, slot_b);
    if (slot_b != slot_a) fail("same tag answered with another slot");
    if (!tw_slot_ready[slot_b]) fail("hit on a ready slot is not ready");
    wait_cycles(20);
    if (table_bursts != bursts_before) fail("a tag hit fetched the table again");
    tw_release(slot_a, 1);
    tw_release(slot_b, 2);
    wait_cycles(4);
    tw_request(3, table_addr(0, 3), 160, 32'd12289, 16, slot_a);
    tw_wait(slot_a, failed);
    if (table_bursts == bursts_before) fail("the tag outlived its last binding");
    tw_check(slot_a, table_addr(0, 3), 160, uncorr_seen);

    // ---- two requests for one tag while its fill is under way share the fill
    u_key.set_latency(300, 300);
    fill_table(table_addr(1, 0), 192);
    bursts_before = table_bursts;
    tw_request(4, table_addr(1, 0), 192, 32'd40961, 15, slot_b);
    tw_request(5, table_addr(1, 0), 192, 32'd40961, 15, slot_c);
    if (slot_b == slot_a || slot_c != slot_b)
      fail("second request for a filling tag not joined to its fill");
    if (tw_slot_ready[slot_b]) fail("slot ready before its fill completed");
    tw_wait(slot_b, failed);
    tw_check(slot_b, table_addr(1, 0), 192, uncorr_seen);
    if (table_bursts - bursts_before != 12) fail("shared fill fetched more than once");
    tw_release(slot_b, 4);
    tw_release(slot_b, 5);
    tw_release(slot_a, 3);
    u_key.set_latency(5, 150);

    // ---- table rewritten at the same address with a new prime: tag miss, new contents
    fill_table(table_addr(2, 0), 128);
    tw_request(6, table_addr(2, 0), 128, 32'd65537, 16, slot_a);
    tw_wait(slot_a, failed);
    tw_check(slot_a, table_addr(2, 0), 128, uncorr_seen);
    fill_table(table_addr(2, 0), 128);
    bursts_before = table_bursts;
    tw_request(7, table_addr(2, 0), 128, 32'd786433, 16, slot_b);
    if (slot_b == slot_a) fail("new prime hit the old tag");
    tw_wait(slot_b, failed);
    if (table_bursts == bursts_before) fail("new prime was not fetched");
    tw_check(slot_b, table_addr(2, 0), 128, uncorr_seen);
    tw_release(slot_a, 6);
    tw_release(slot_b, 7);

    // ---- TW_INVAL on a bound slot: the next request for the same tag fetches again
    fill_table(table_addr(3, 0), 96);
    tw_request(8, table_addr(3, 0), 96, 32'd97, 10, slot_a);
    tw_wait(slot_a, failed);
    write_tw_inval();
    bursts_before = table_bursts;
    tw_request(9, table_addr(3, 0), 96, 32'd97, 10, slot_b);
    if (slot_b == slot_a) fail("TW_INVAL left the tag valid");
    tw_wait(slot_b, failed);
    if (table_bursts == bursts_before) fail("request after TW_INVAL was not fetched");
    tw_check(slot_a, table_addr(3, 0), 96, uncorr_seen);
    tw_check(slot_b, table_addr(3, 0), 96, uncorr_seen);
    tw_release(slot_a, 8);
    tw_release(slot_b, 9);

    // ---- TW_INVAL during a fill: the fill completes for its binding, then the tag is gone
    u_key.set_latency(250, 250);
    fill_table(table_addr(4, 0), 192);
    tw_request(10, table_addr(4, 0), 192, 32'd7681, 12, slot_a);
    wait_cycles(50);
    if (tw_slot_ready[slot_a]) fail("fill finished too early for the test");
    write_tw_inval();
    tw_wait(slot_a, failed);
    if (failed) fail("fill failed after TW_INVAL");
    tw_check(slot_a, table_addr(4, 0), 192, uncorr_seen);
    tw_request(11, table_addr(4, 0), 192, 32'd7681, 12, slot_b);
    if (slot_b == slot_a) fail("tag filled across TW_INVAL is still valid");
    tw_wait(slot_b, failed);
    tw_release(slot_a, 10);
    tw_release(slot_b, 11);

    // ---- kill of one context while its fill is in flight and another context is bound
    fill_table(table_addr(5, 1), 192);
    tw_request(3, table_addr(5, 1), 192, 32'd257, 11, slot_a);
    tw_request(4, table_addr(5, 1), 192, 32'd257, 11, slot_b);
    if (slot_a != slot_b) fail("second context not bound to the fill");
    kill(3, slot_a);
    tw_wait(slot_b, failed);
    if (failed) fail("fill bound to a live context failed after the kill");
    tw_check(slot_b, table_addr(5, 1), 192, uncorr_seen);
    tw_release(slot_b, 4);

    // ---- shared fill released by one context, then the other killed: the fill is abandoned
    u_key.set_latency(250, 250);
    fill_table(table_addr(5, 2), 192);
    tw_request(6, table_addr(5, 2), 192, 32'd769, 11, slot_a);
    tw_request(7, table_addr(5, 2), 192, 32'd769, 11, slot_b);
    if (slot_a != slot_b) fail("second context not bound to the shared fill");
    tw_release(slot_a, 6);
    bursts_before = ready_rises;
    kill(7, -1);
    wait_cycles(800);
    if (ready_rises != bursts_before) fail("fill kept for a context that had released it");
    tw_release(slot_b, 7);
    wait_cycles(400);
    if (!key_idle) fail("abandoned shared fill still in flight");
    bursts_before = table_bursts;
    tw_request(8, table_addr(5, 2), 192, 32'd769, 11, slot_c);
    tw_wait(slot_c, failed);
    if (table_bursts == bursts_before) fail("abandoned shared fill left its tag valid");
    tw_check(slot_c, table_addr(5, 2), 192, uncorr_seen);
    tw_release(slot_c, 8);
    u_key.set_latency(5, 150);

    // ---- kill with no other binding: the fill drains and is discarded
    fill_table(table_addr(6, 0), 192);
    tw_request(5, table_addr(6, 0), 192, 32'd3329, 12, slot_a);
    wait_cycles(30);
    bursts_before = ready_rises;
    kill(5, slot_a);
    wait_cycles(600);
    if (ready_rises != bursts_before) fail("discarded fill became ready");
    if (!key_idle) fail("discarded fill still in flight");
    bursts_before = table_bursts;
    tw_request(6, table_addr(6, 0), 192, 32'd3329, 12, slot_b);
    tw_wait(slot_b, failed);
    if (table_bursts == bursts_before) fail("discarded fill left its tag valid");
    tw_check(slot_b, table_addr(6, 0), 192, uncorr_seen);
    tw_release(slot_b, 6);

    // ---- kill with key bursts in flight
    make_op(12, 7, 3, 12, 1, `LMF_ST_ABORTED);
    make_op(13, 8, 1, 11, 1, `LMF_ST_CLEAN);
    issue(12);
    issue(13);
    wait_cycles(400);
    if (op_done[12]) fail("key load ended before the kill");
    kill(7, -1);
    check_op(12);
    check_op(13);
    u_key.set_latency(5, 150);
    wait_idle();
    if (ctx_bursts != 16'd0) fail("burst status left set with the streamer idle");

    // ---- kill while memory holds the context's key reads for 6,000 cycles
    u_key.set_latency(6000, 6000);
    make_op(14, 9, 0, 10, 0, `LMF_ST_ABORTED);
    issue(14);
    while (out_key[9] < 4 && cycle < 1000000) @(posedge clk);
    u_key.set_latency(5, 150);
    kill(9, -1);
    if (kill_ack_cycles > 200)
      fail($sformatf("kill of held key reads acknowledged after %0d cycles", kill_ack_cycles));
    if (!op_done[14]) fail("held key load not completed at the acknowledge");
    check_op(14);
    make_op(15, 10, 1, 11, 1, `LMF_ST_CLEAN);
    issue(15);
    check_op(15);
    if (out_key[9] == 0) fail("another context waited for the held key reads");
    if (!ctx_bursts[9]) fail("burst status of the killed context cleared with key reads held");
    while (out_key[9] != 0 && cycle < 1000000) @(posedge clk);
    wait_cycles(4);
    if (ctx_bursts[9]) fail("burst status of the killed context still set after its key reads");
    wait_idle();
    $display("tb_key: kill with key reads held 6000 cycles acknowledged in %0d cycles",
             kill_ack_cycles);

    // ---- four killed key loads with their first reads held, then other contexts at once
    // One held burst also carries an error. The operation table must take new work as soon as the
    // kills complete, and the late beats and error of the dead bursts must not reach the key loads
    // that reuse the entries.
    u_key.set_latency(10, 10);
    for (int i = 0; i < 4; i++) begin
      make_op(16 + i, i, 0, 10, 0, `LMF_ST_ABORTED);
      u_key.memory.hold_range(i, op_addr[16+i], op_addr[16+i] + 63, 3000);
      issue(16 + i);
    end
    u_key.inject_range_error(0, op_addr[18], op_addr[18], `LMF_AXI_RESP_SLVERR);
    wait_cycles(300);
    for (int c = 0; c < 4; c++)
    if (out_key[c] != 1)
      fail($sformatf("context %0d has %0d key reads out, expected 1 held", c, out_key[c]));
    err_pulses = 0;
    for (int c = 0; c < 4; c++) begin
      kill_cycles[c] = cycle;
      kill(c, -1);
    end
    for (int i = 0; i < 4; i++) begin
      if (!op_done[16+i] || op_status[16+i] != `LMF_ST_ABORTED)
        fail($sformatf("killed key load of context %0d not completed as aborted", i));
    end
    next_cycles = cycle;
    make_op(20, 5, 0, 10, 0, `LMF_ST_CLEAN);
    issue(20);
    check_op(20);
    next_cycles = cycle - next_cycles;
    if (next_cycles > 400)
      fail($sformatf(
           "key load of another context took %0d cycles behind four killed loads", next_cycles));
    if (out_key[0] + out_key[1] + out_key[2] + out_key[3] != 4)
      fail("held key reads returned early");
    for (int c = 0; c < 4; c++)
    if (!ctx_bursts[c]) fail("burst status of a killed context cleared");
    rounds = 0;
    while ((out_key[0] + out_key[1] + out_key[2] + out_key[3] != 0 || rounds < 8) && cycle < 1000000) begin
      for (int i = 0; i < 4; i++) begin
        make_op(21 + i, 5 + i, 0, 10, 1, `LMF_ST_CLEAN);
        issue(21 + i);
      end
      for (int i = 0; i < 4; i++) check_op(21 + i);
      rounds++;
    end
    wait_idle();
    for (int i = 0; i < 4; i++)
    if (written_after(16 + i, kill_cycles[i] + 16))
      fail("key data of a dead burst was written to the scratchpad");
    if (err_pulses != 1)
      fail($sformatf("%0d error pulses for one held key read with an error, expected 1", err_pulses
           ));
    if (ctx_bursts != 16'd0) fail("burst status left set with the streamer idle");
    for (int i = 0; i < 4; i++) check_op(16 + i);
    u_key.clear_errors();
    for (int i = 0; i < 4; i++) u_key.memory.clear_hold(i);
    $display(
        "tb_key: next key load %0d cycles after four kills with reads held, %0d rounds beside them",
        next_cycles, rounds);

    // ---- error pulses count bursts: the second and fourth bursts of one key load fail
    u_key.set_latency(200, 200);
    err_pulses = 0;
    make_op(24, 6, 0, 10, 0, `LMF_ST_BUSERR);
    u_key.inject_range_error(0, op_addr[24] + 1024, op_addr[24] + 1024, `LMF_AXI_RESP_SLVERR);
    u_key.inject_range_error(1, op_addr[24] + 3072, op_addr[24] + 3072, `LMF_AXI_RESP_DECERR);
    issue(24);
    check_op(24);
    wait_idle();
    u_key.clear_errors();
    if (err_pulses != 2)
      fail($sformatf("%0d error pulses for two key bursts, expected 2", err_pulses));
    u_key.set_latency(5, 150);

    // ---- error response on a fill shared by two contexts
    fill_table(table_addr(7, 0), 192);
    u_key.inject_range_error(0, table_addr(7, 100), table_addr(7, 100), `LMF_AXI_RESP_SLVERR);
    tw_request(9, table_addr(7, 0), 192, 32'd12289, 16, slot_a);
    tw_request(10, table_addr(7, 0), 192, 32'd12289, 16, slot_b);
    tw_wait(slot_a, failed);
    if (!failed || !tw_slot_err[slot_b] || slot_a != slot_b)
      fail("shared fill error not seen by both");
    tw_release(slot_a, 9);
    tw_release(slot_b, 10);
    wait_cycles(400);
    u_key.clear_errors();
    tw_request(11, table_addr(7, 0), 192, 32'd12289, 16, slot_a);
    if (tw_slot_err[slot_a]) fail("slot error not cleared by its next request");
    tw_wait(slot_a, failed);
    if (failed) fail("refetch after an error failed");

    // ---- uncorrectable twiddle word: the slot is invalidated while still bound
    corrupt_twiddle_beat(slot_a, 40);
    tw_check(slot_a, table_addr(7, 0), 192, uncorr_seen);
    if (!uncorr_seen) fail("uncorrectable twiddle word not reported");
    bursts_before = table_bursts;
    tw_request(12, table_addr(7, 0), 192, 32'd12289, 16, slot_b);
    if (slot_b == slot_a) fail("slot with an uncorrectable word still hit");
    tw_wait(slot_b, failed);
    if (table_bursts == bursts_before) fail("invalidated table not fetched again");
    tw_check(slot_b, table_addr(7, 0), 192, uncorr_seen);
    if (uncorr_seen) fail("refetched table still uncorrectable");
    tw_release(slot_a, 11);
    tw_release(slot_b, 12);

    // ---- two fills abandoned by kills while memory holds their reads for 4,000 cycles
    // A third context's table must fill at once. The dead bursts, one with an error, come back
    // while the slot they were sent for fills another table, and must not reach it.
    u_key.set_latency(10, 10);
    fill_table(table_addr(9, 0), 192);
    fill_table(table_addr(10, 0), 192);
    fill_table(table_addr(11, 0), 192);
    fill_table(table_addr(12, 0), 192);
    u_key.memory.hold_range(0, table_addr(9, 0), table_addr(9, 191), 4000);
    u_key.memory.hold_range(1, table_addr(10, 0), table_addr(10, 191), 4000);
    u_key.memory.hold_range(2, table_addr(12, 0), table_addr(12, 191), 4600);
    u_key.inject_range_error(0, table_addr(10, 40), table_addr(10, 40), `LMF_AXI_RESP_SLVERR);
    table_err_pulses = 0;
    tw_request(12, table_addr(9, 0), 192, 32'd12289, 16, slot_a);
    tw_request(13, table_addr(10, 0), 192, 32'd12289, 16, slot_b);
    if (slot_a == slot_b) fail("two tables answered with one slot");
    wait_cycles(100);
    if (out_key[16] != 24) fail($sformatf("%0d table bursts out, expected 24 held", out_key[16]));
    kill(12, slot_a);
    kill(13, slot_b);
    next_cycles = cycle;
    tw_request(14, table_addr(11, 0), 192, 32'd12289, 16, slot_c);
    tw_wait(slot_c, failed);
    next_cycles = cycle - next_cycles;
    if (failed) fail("fill behind two abandoned fills failed");
    if (next_cycles > 400)
      fail($sformatf("table fill took %0d cycles behind two abandoned fills", next_cycles));
    if (out_key[16] != 24) fail("held table reads returned early");
    tw_check(slot_c, table_addr(11, 0), 192, uncorr_seen);
    tw_request(15, table_addr(12, 0), 192, 32'd12289, 16, slot_d);
    if (slot_d == slot_c) fail("second live table answered with a bound slot");
    while (out_key[16] > 12 && cycle < 1000000) @(posedge clk);
    if (tw_slot_ready[slot_d] || tw_slot_err[slot_d])
      fail("slot ended its fill while the dead bursts returned");
    tw_wait(slot_d, failed);
    if (failed) fail("error response of a dead burst reached a live fill");
    tw_check(slot_d, table_addr(12, 0), 192, uncorr_seen);
    tw_check(slot_c, table_addr(11, 0), 192, uncorr_seen);
    if (table_err_pulses != 1)
      fail($sformatf("%0d table error pulses for one dead burst with an error, expected 1",
                     table_err_pulses));
    tw_release(slot_c, 14);
    tw_release(slot_d, 15);
    u_key.clear_errors();
    for (int i = 0; i < 3; i++) u_key.memory.clear_hold(i);
    wait_idle();
    $display("tb_key: table fill %0d cycles after two abandoned fills with reads held",
             next_cycles);

    // ---- uncorrectable key buffer word: the load completes ST_RESIDUE and writes nothing more
    u_key.set_latency(100, 100);
    u_key.set_interleave(0);
    make_op(14, 9, 0, 12, 0, `LMF_ST_RESIDUE);
    issue(14);
    begin
      integer start;
      integer address;
      start = cycle;
      while (!(dut.r_write && dut.r_beat_reg == 4'd5) && cycle - start < 5000) @(posedge clk);
      address = {dut.r_target_reg[5:0], 4'd5};
      @(posedge clk);
      @(negedge clk);
      corrupt_key_beat(address);
    end
    check_op(14);
    if (poisoned_rows != 0) fail("poisoned word written by a stopped key load");
    wait_idle();
    $display("tb_key: twiddle and fault cases done at cycle %0d", cycle);

    // ---- reset in mid-traffic, then a key load in the first cycle after reset
    u_key.set_latency(20, 200);
    for (int i = 0; i < 3; i++) begin
      make_op(20 + i, i, 2, 12, 1, ANY_STATUS);
      issue(20 + i);
    end
    fill_table(table_addr(8, 0), 192);
    tw_request(1, table_addr(8, 0), 192, 32'd5, 13, slot_a);
    wait_cycles(500);
    make_op(24, 4, 1, 11, 1, `LMF_ST_CLEAN);
    preload_tag = 24;
    rst_n <= 1'b0;
    wait_cycles(4);
    rst_n <= 1'b1;
    @(posedge clk);
    preload_tag = -1;
    if (!iss_valid) fail("preloaded key load not on the port after reset");
    if (tw_slot_ready != 2'b00 || tw_slot_err != 2'b00) fail("twiddle slots survived reset");
    for (int i = 0; i < 3; i++) retire(20 + i);
    clear_monitor();
    check_op(24);
    tw_request(2, table_addr(8, 0), 192, 32'd5, 13, slot_a);
    tw_wait(slot_a, failed);
    tw_check(slot_a, table_addr(8, 0), 192, uncorr_seen);
    tw_release(slot_a, 2);
    wait_idle();

    if (u_key.memory.protocol_errors != 0) fail("key store model saw protocol errors");
    if (errors == 0) $display("PASS tb_key: %0d cycles", cycle);
    else $display("FAIL tb_key: %0d errors", errors);
    $finish;
  end

endmodule
