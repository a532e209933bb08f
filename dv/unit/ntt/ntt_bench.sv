// Bench for the NTT unit: scratchpad, translation and twiddle-service models and a script runner.
`include "lmf_defs.vh"

module ntt_bench #(
    parameter LANES = 16,
    parameter WATCHDOG = 2000000
) ();

  localparam MODEL_PAGES = 2048;  // every page number the scratchpad port can name
  localparam ROW_BITS = LANES * `LMF_LANE_W;
  localparam TABLES = 16;
  localparam TABLE_BEATS = 256;
  localparam RD_LAT = `LMF_SPM_RD_LATENCY;
  localparam WR_LAT = `LMF_SPM_WR_LATENCY;
  localparam XLT_DEPTH = 16;

  // script commands
  localparam C_END = 0;
  localparam C_LOAD = 1;
  localparam C_TABLE = 2;
  localparam C_ISSUE = 3;
  localparam C_WAIT = 4;
  localparam C_CHECK = 5;
  localparam C_MUL = 6;
  localparam C_KILL = 7;
  localparam C_FAULT = 8;
  localparam C_IDLE = 9;
  localparam C_CLEARTAGS = 10;
  localparam C_TIMING = 11;
  localparam C_POISON = 12;
  localparam C_CHECKPOISON = 13;
  localparam C_UPSET = 14;
  localparam C_XLT_ERR = 15;
  localparam C_GUARD = 16;

  // upset targets: fields of the next micro-operation, then registers of the running slot
  localparam U_UOP_Q = 0;
  localparam U_UOP_CNST = 1;
  localparam U_Q = 2;
  localparam U_Q_RES = 3;
  localparam U_CNST = 4;
  localparam U_CNST_RES = 5;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = !clk;

  // DUT PORTS
  reg                                     iss_valid = 1'b0;
  wire                                    iss_ready;
  reg  [                  `LMF_UOP_W-1:0] iss_uop = '0;
  reg  [                  `LMF_TAG_W-1:0] iss_tag = '0;
  reg                                     iss_retry = 1'b0;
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
  wire                                    rd_req_valid;
  reg                                     rd_req_ready = 1'b0;
  wire                                    rd_req_write;
  wire [                 `LMF_BANK_W-1:0] rd_req_bank;
  wire [                 `LMF_PAGE_W-1:0] rd_req_page;
  reg                                     rd_rsp_valid = 1'b0;
  reg  [                    ROW_BITS-1:0] rd_rsp_rdata = '0;
  wire                                    wr_req_valid;
  reg                                     wr_req_ready = 1'b0;
  wire                                    wr_req_write;
  wire [                 `LMF_BANK_W-1:0] wr_req_bank;
  wire [                 `LMF_PAGE_W-1:0] wr_req_page;
  wire [                       LANES-1:0] wr_req_wen;
  wire [                    ROW_BITS-1:0] wr_req_wdata;
  reg                                     wr_err = 1'b0;
  wire                                    tw_req_valid;
  reg                                     tw_req_ready = 1'b0;
  wire [                  `LMF_CTX_W-1:0] tw_req_ctx;
  wire [                 `LMF_ADDR_W-1:0] tw_req_addr;
  wire [                             7:0] tw_req_beats;
  wire [                 `LMF_WORD_W-1:0] tw_req_q;
  wire [                 `LMF_LOGN_W-1:0] tw_req_logn;
  reg                                     tw_rsp_valid = 1'b0;
  reg                                     tw_rsp_slot = 1'b0;
  reg  [                             1:0] tw_slot_ready = 2'b00;
  reg  [                             1:0] tw_slot_err = 2'b00;
  wire                                    tw_rd_valid;
  wire                                    tw_rd_slot;
  wire [                             7:0] tw_rd_beat;
  reg  [             `LMF_AXI_DATA_W-1:0] tw_rd_data = '0;
  reg  [                    16*7-1:0] tw_rd_res = '0;
  reg                                     tw_rd_uncorr = 1'b0;
  wire                                    tw_release_valid;
  wire                                    tw_release_slot;
  reg                                     kill_valid = 1'b0;
  reg  [                  `LMF_CTX_W-1:0] kill_ctx = '0;
  wire                                    kill_ack;

  lmf_ntt_top #(
      .LANES(LANES)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .iss_valid       (iss_valid),
      .iss_ready       (iss_ready),
      .iss_uop         (iss_uop),
      .iss_tag         (iss_tag),
      .iss_retry       (iss_retry),
      .cpl_valid       (cpl_valid),
      .cpl_tag         (cpl_tag),
      .cpl_status      (cpl_status),
      .xlt_req_valid   (xlt_req_valid),
      .xlt_req_ready   (xlt_req_ready),
      .xlt_req_tag     (xlt_req_tag),
      .xlt_req_opnd    (xlt_req_opnd),
      .xlt_req_limb    (xlt_req_limb),
      .xlt_req_block   (xlt_req_block),
      .xlt_rsp_valid   (xlt_rsp_valid),
      .xlt_rsp_pages   (xlt_rsp_pages),
      .xlt_rsp_err     (xlt_rsp_err),
      .spm_rd_req_valid(rd_req_valid),
      .spm_rd_req_ready(rd_req_ready),
      .spm_rd_req_write(rd_req_write),
      .spm_rd_req_bank (rd_req_bank),
      .spm_rd_req_page (rd_req_page),
      .spm_rd_rsp_valid(rd_rsp_valid),
      .spm_rd_rsp_rdata(rd_rsp_rdata),
      .spm_wr_req_valid(wr_req_valid),
      .spm_wr_req_ready(wr_req_ready),
      .spm_wr_req_write(wr_req_write),
      .spm_wr_req_bank (wr_req_bank),
      .spm_wr_req_page (wr_req_page),
      .spm_wr_req_wen  (wr_req_wen),
      .spm_wr_req_wdata(wr_req_wdata),
      .spm_wr_err      (wr_err),
      .tw_req_valid    (tw_req_valid),
      .tw_req_ready    (tw_req_ready),
      .tw_req_ctx      (tw_req_ctx),
      .tw_req_addr     (tw_req_addr),
      .tw_req_beats    (tw_req_beats),
      .tw_req_q        (tw_req_q),
      .tw_req_logn     (tw_req_logn),
      .tw_rsp_valid    (tw_rsp_valid),
      .tw_rsp_slot     (tw_rsp_slot),
      .tw_slot_ready   (tw_slot_ready),
      .tw_slot_err     (tw_slot_err),
      .tw_rd_valid     (tw_rd_valid),
      .tw_rd_slot      (tw_rd_slot),
      .tw_rd_beat      (tw_rd_beat),
      .tw_rd_data      (tw_rd_data),
      .tw_rd_res       (tw_rd_res),
      .tw_rd_uncorr    (tw_rd_uncorr),
      .tw_release_valid(tw_release_valid),
      .tw_release_slot (tw_release_slot),
      .kill_valid      (kill_valid),
      .kill_ctx        (kill_ctx),
      .kill_ack        (kill_ack)
  );

  // KNOBS
  integer rd_stall_pct = 20;
  integer wr_stall_pct = 20;
  integer xlt_max_delay = 12;
  integer fill_min = 20;
  integer fill_max = 200;
  integer errors = 0;
  integer uop_upset_field = -1;  // field of the next micro-operation to upset
  integer uop_upset_bit = 0;
  integer cycle = 0;
  string casedir;
  string script;

  // =====================================================================
  // SCRATCHPAD MODEL
  // =====================================================================
  bit [31:0] mem_data[0:MODEL_PAGES*4*LANES-1];
  bit mem_poison[0:MODEL_PAGES*4*LANES-1];

  // PAGE GUARD
  // While armed, every read must hit a page from a good translation answer, and every write a
  // destination or scratch page from one.
  bit guard_armed = 1'b0;
  bit page_readable[0:MODEL_PAGES-1];
  bit page_writable[0:MODEL_PAGES-1];

  function automatic [6:0] res127(input [31:0] value);
    res127 = value % 127;
  endfunction

  function automatic integer mem_index(input integer page, input integer bank, input integer lane);
    mem_index = (page * 4 + bank) * LANES + lane;
  endfunction

  reg [RD_LAT-1:0] rd_pipe_valid = '0;
  reg [`LMF_PAGE_W+1:0] rd_pipe_addr[0:RD_LAT-1];
  reg [WR_LAT-1:0] wr_pipe_err = '0;
  integer wr_count = 0;
  integer wr_fault_at = -1;
  integer rd_grant_turn = 0;

  // Grants are decided on the falling edge from the DUT's registered requests, so both
  // simulators see them settled at the next rising edge.
  always @(negedge clk) begin
    reg rd_ok;
    reg wr_ok;
    rd_ok = ($urandom % 100) >= rd_stall_pct;
    wr_ok = ($urandom % 100) >= wr_stall_pct;
    if (rd_req_valid && wr_req_valid && rd_req_bank == wr_req_bank) begin
      rd_grant_turn = !rd_grant_turn;
      if (rd_grant_turn) wr_ok = 1'b0;
      else rd_ok = 1'b0;
    end
    rd_req_ready <= rd_ok;
    wr_req_ready <= wr_ok;
  end

  always @(posedge clk) begin
    integer stage;
    integer lane;
    reg [ROW_BITS-1:0] row;
    reg mismatch;
    // read pipeline
    rd_rsp_valid <= rd_pipe_valid[RD_LAT-2];
    if (rd_pipe_valid[RD_LAT-2]) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        integer index;
        index = mem_index(rd_pipe_addr[RD_LAT-2][`LMF_PAGE_W+1:2],
                          rd_pipe_addr[RD_LAT-2][1:0], lane);
        row[lane*40+:40] = {
          mem_poison[index], res127(mem_data[index]) ^ {6'd0, mem_poison[index]}, mem_data[index]
        };
      end
      rd_rsp_rdata <= row;
    end
    for (stage = RD_LAT - 1; stage > 0; stage = stage - 1) begin
      rd_pipe_valid[stage] <= rd_pipe_valid[stage-1];
      rd_pipe_addr[stage]  <= rd_pipe_addr[stage-1];
    end
    rd_pipe_valid[0] <= rd_req_valid && rd_req_ready && rst_n;
    rd_pipe_addr[0]  <= {rd_req_page, rd_req_bank};
    if (guard_armed && rd_req_valid && rd_req_ready && rst_n && !page_readable[rd_req_page]) begin
      $display("FAIL read of page %0d, which no good translation named", rd_req_page);
      errors = errors + 1;
    end
    if (rd_req_valid && rd_req_write) begin
      $display("FAIL read port asked to write");
      errors = errors + 1;
    end

    // write port and its recheck
    mismatch = 1'b0;
    if (guard_armed && wr_req_valid && wr_req_ready && rst_n && !page_writable[wr_req_page]) begin
      $display("FAIL write of page %0d, which no good translation named", wr_req_page);
      errors = errors + 1;
    end
    if (wr_req_valid && wr_req_ready && rst_n) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (wr_req_wen[lane]) begin
          integer index;
          index = mem_index(wr_req_page, wr_req_bank, lane);
          mem_data[index] = wr_req_wdata[lane*40+:32];
          mem_poison[index] = wr_req_wdata[lane*40+39];
          if (!wr_req_wdata[lane*40+39]
              && res127(wr_req_wdata[lane*40+:32]) != wr_req_wdata[lane*40+32+:7]) begin
            mismatch = 1'b1;
          end
        end
      end
      if (mismatch) begin
        $display("FAIL write-port residue mismatch at page %0d bank %0d", wr_req_page, wr_req_bank);
        errors = errors + 1;
      end
      if (wr_count == wr_fault_at) mismatch = 1'b1;
      wr_count = wr_count + 1;
    end
    wr_pipe_err <= {wr_pipe_err[WR_LAT-2:0], mismatch};
    wr_err <= wr_pipe_err[WR_LAT-2];
  end

  // =====================================================================
  // TRANSLATION MODEL
  // =====================================================================
  integer op_src[0:31];
  integer op_dst[0:31];
  integer op_scr[0:31];
  integer op_np[0:31];
  integer xlt_queue_time[0:XLT_DEPTH-1];
  reg [`LMF_BLOCK_PAGES*`LMF_PAGE_W-1:0] xlt_queue_pages[0:XLT_DEPTH-1];
  reg xlt_queue_err[0:XLT_DEPTH-1];
  reg xlt_queue_write[0:XLT_DEPTH-1];
  integer xlt_queue_count[0:XLT_DEPTH-1];
  integer xlt_head = 0;
  integer xlt_tail = 0;
  integer xlt_count = 0;
  integer xlt_err_tag = -1;  // operation whose request is answered with an error
  integer xlt_err_opnd = 0;
  integer xlt_err_left = 0;  // matching requests still to pass before the failing one

  function automatic integer limb_page(input integer base, input integer np, input integer index);
    limb_page = base + ((index ^ 5) & (np - 1));
  endfunction

  always @(negedge clk) begin
    xlt_req_ready <= (xlt_count < XLT_DEPTH - 1) && (($urandom % 4) != 0);
  end

  always @(posedge clk) begin
    integer base;
    integer page;
    integer np;
    integer used;
    reg [`LMF_BLOCK_PAGES*`LMF_PAGE_W-1:0] pages;
    reg failed;
    xlt_rsp_valid <= 1'b0;
    xlt_rsp_err   <= 1'b0;
    if (xlt_req_valid && xlt_req_ready && rst_n) begin
      np = op_np[xlt_req_tag];
      case (xlt_req_opnd)
        `LMF_OPND_SRC0: base = op_src[xlt_req_tag];
        `LMF_OPND_DST: base = op_dst[xlt_req_tag];
        `LMF_OPND_SCRATCH: base = op_scr[xlt_req_tag];
        default: begin
          base = 0;
          $display("FAIL translation of operand %0d", xlt_req_opnd);
          errors = errors + 1;
        end
      endcase
      base = base + xlt_req_limb * np;
      pages = '0;
      used = 0;
      for (page = 0; page < `LMF_BLOCK_PAGES; page = page + 1) begin
        if (xlt_req_block * 8 + page < np) begin
          pages[page*`LMF_PAGE_W+:`LMF_PAGE_W] = limb_page(base, np, xlt_req_block * 8 + page);
          used = used + 1;
        end
      end

      // forced error answer, with zero pages as the memory manager returns them
      failed = 1'b0;
      if (xlt_req_tag == xlt_err_tag && xlt_req_opnd == xlt_err_opnd) begin
        if (xlt_err_left == 0) begin
          failed = 1'b1;
          pages = '0;
          xlt_err_tag = -1;
          $display("translation error on tag %0d operand %0d limb %0d block %0d at cycle %0d",
                   xlt_req_tag, xlt_req_opnd, xlt_req_limb, xlt_req_block, cycle);
        end else begin
          xlt_err_left = xlt_err_left - 1;
        end
      end

      xlt_queue_pages[xlt_tail] = pages;
      xlt_queue_err[xlt_tail] = failed;
      xlt_queue_write[xlt_tail] = (xlt_req_opnd == `LMF_OPND_DST)
          || (xlt_req_opnd == `LMF_OPND_SCRATCH);
      xlt_queue_count[xlt_tail] = used;
      xlt_queue_time[xlt_tail] = cycle + 2 + ($urandom % xlt_max_delay);
      xlt_tail = (xlt_tail + 1) % XLT_DEPTH;
      xlt_count = xlt_count + 1;
    end
    if (xlt_count > 0 && cycle >= xlt_queue_time[xlt_head]) begin
      xlt_rsp_valid <= 1'b1;
      xlt_rsp_pages <= xlt_queue_pages[xlt_head];
      xlt_rsp_err   <= xlt_queue_err[xlt_head];
      if (!xlt_queue_err[xlt_head]) begin
        for (page = 0; page < xlt_queue_count[xlt_head]; page = page + 1) begin
          page_readable[xlt_queue_pages[xlt_head][page*`LMF_PAGE_W+:`LMF_PAGE_W]] = 1'b1;
          if (xlt_queue_write[xlt_head]) begin
            page_writable[xlt_queue_pages[xlt_head][page*`LMF_PAGE_W+:`LMF_PAGE_W]] = 1'b1;
          end
        end
      end
      xlt_head = (xlt_head + 1) % XLT_DEPTH;
      xlt_count = xlt_count - 1;
    end
  end

  // =====================================================================
  // TWIDDLE SERVICE MODEL
  // =====================================================================
  bit [31:0] host_table[0:TABLES*TABLE_BEATS*16-1];
  bit [31:0] slot_mem[0:2*TABLE_BEATS*16-1];
  reg slot_tag_valid[0:1];
  reg [`LMF_ADDR_W-1:0] slot_addr[0:1];
  reg [7:0] slot_beats[0:1];
  reg [31:0] slot_q[0:1];
  reg [4:0] slot_logn[0:1];
  integer slot_binds[0:1];
  integer slot_fill_done[0:1];
  reg slot_filling[0:1];
  reg slot_fill_bad[0:1];
  integer slot_last_use[0:1];
  reg tw_pending = 1'b0;
  reg [`LMF_ADDR_W-1:0] pend_addr;
  reg [7:0] pend_beats;
  reg [31:0] pend_q;
  reg [4:0] pend_logn;
  integer fill_fault = 0;
  integer tw_reads = 0;
  integer tw_uncorr_at = -1;
  integer tw_flip_at = -1;  // twiddle read whose word 0 has bit 20 flipped after its residue
  integer uncorr_cycle = -10;
  reg [1:0] tw_rd_pipe_valid = 2'b00;
  reg [8:0] tw_rd_pipe_addr[0:1];
  integer requests_open = 0;

  initial begin
    integer slot;
    for (slot = 0; slot < 2; slot = slot + 1) begin
      slot_tag_valid[slot] = 1'b0;
      slot_binds[slot] = 0;
      slot_filling[slot] = 1'b0;
      slot_fill_bad[slot] = 1'b0;
      slot_last_use[slot] = 0;
      slot_fill_done[slot] = 0;
    end
  end

  always @(negedge clk) begin
    tw_req_ready <= !tw_pending && (($urandom % 3) != 0);
  end

  always @(posedge clk) begin
    integer slot;
    integer chosen;
    integer word;
    tw_rsp_valid <= 1'b0;
    if (tw_req_valid && tw_req_ready && rst_n) begin
      tw_pending = 1'b1;
      pend_addr = tw_req_addr;
      pend_beats = tw_req_beats;
      pend_q = tw_req_q;
      pend_logn = tw_req_logn;
      if (tw_req_beats > 192 || tw_req_beats == 0) begin
        $display("FAIL table request of %0d beats", tw_req_beats);
        errors = errors + 1;
      end
    end else if (tw_pending) begin
      chosen = -1;
      for (slot = 0; slot < 2; slot = slot + 1) begin
        if (slot_tag_valid[slot] && slot_addr[slot] == pend_addr && slot_beats[slot] == pend_beats
            && slot_q[slot] == pend_q && slot_logn[slot] == pend_logn) chosen = slot;
      end
      if (chosen < 0) begin
        for (slot = 0; slot < 2; slot = slot + 1) begin
          if (slot_binds[slot] == 0 && !slot_filling[slot]
              && (chosen < 0 || slot_last_use[slot] < slot_last_use[chosen])) chosen = slot;
        end
        if (chosen >= 0) begin
          slot_tag_valid[chosen] = 1'b0;
          slot_filling[chosen] = 1'b1;
          slot_fill_bad[chosen] = (fill_fault != 0);
          fill_fault = 0;
          slot_addr[chosen] = pend_addr;
          slot_beats[chosen] = pend_beats;
          slot_q[chosen] = pend_q;
          slot_logn[chosen] = pend_logn;
          slot_fill_done[chosen] = cycle + fill_min + ($urandom % (fill_max - fill_min + 1));
          tw_slot_ready[chosen] <= 1'b0;
          tw_slot_err[chosen] <= 1'b0;
        end
      end
      if (chosen >= 0) begin
        slot_binds[chosen] = slot_binds[chosen] + 1;
        slot_last_use[chosen] = cycle;
        tw_rsp_valid <= 1'b1;
        tw_rsp_slot <= chosen;
        tw_pending = 1'b0;
      end
    end

    for (slot = 0; slot < 2; slot = slot + 1) begin
      if (slot_filling[slot] && cycle >= slot_fill_done[slot]) begin
        slot_filling[slot] = 1'b0;
        if (slot_fill_bad[slot]) begin
          tw_slot_err[slot] <= 1'b1;
        end else begin
          for (word = 0; word < TABLE_BEATS * 16; word = word + 1) begin
            slot_mem[slot*TABLE_BEATS*16+word] =
                host_table[(slot_addr[slot] >> 16) * TABLE_BEATS * 16 + word];
          end
          slot_tag_valid[slot] = 1'b1;
          tw_slot_ready[slot] <= 1'b1;
        end
      end
    end

    if (tw_release_valid) begin
      if (slot_binds[tw_release_slot] == 0) begin
        $display("FAIL release of an unbound slot");
        errors = errors + 1;
      end else begin
        slot_binds[tw_release_slot] = slot_binds[tw_release_slot] - 1;
      end
    end

    // slot reads, two cycles
    tw_rd_pipe_valid <= {tw_rd_pipe_valid[0], tw_rd_valid && rst_n};
    tw_rd_pipe_addr[0] <= {tw_rd_slot, tw_rd_beat};
    tw_rd_uncorr <= 1'b0;
    if (tw_rd_pipe_valid[0]) begin
      for (word = 0; word < 16; word = word + 1) begin
        tw_rd_data[word*32+:32] <= slot_mem[tw_rd_pipe_addr[0][8]*TABLE_BEATS*16
                                            + tw_rd_pipe_addr[0][7:0]*16 + word];
        tw_rd_res[word*7+:7] <= res127(slot_mem[tw_rd_pipe_addr[0][8]*TABLE_BEATS*16
                                                + tw_rd_pipe_addr[0][7:0]*16 + word]);
      end
      // Reads already on their way when the slot was invalidated are allowed.
      if (!tw_slot_ready[tw_rd_pipe_addr[0][8]] && cycle > uncorr_cycle + 3) begin
        $display("FAIL read of slot %0d before its fill", tw_rd_pipe_addr[0][8]);
        errors = errors + 1;
      end
      if (tw_reads == tw_flip_at) begin
        tw_rd_data[20] <= !slot_mem[tw_rd_pipe_addr[0][8]*TABLE_BEATS*16
                                    + tw_rd_pipe_addr[0][7:0]*16][20];
      end
      if (tw_reads == tw_uncorr_at) begin
        tw_rd_uncorr <= 1'b1;
        uncorr_cycle = cycle;
        slot_tag_valid[tw_rd_pipe_addr[0][8]] = 1'b0;
        tw_slot_ready[tw_rd_pipe_addr[0][8]] <= 1'b0;
      end
      tw_reads = tw_reads + 1;
    end
  end

  // =====================================================================
  // COMPLETIONS
  // =====================================================================
  reg done_seen[0:31];
  reg [2:0] done_status[0:31];
  integer issue_cycle[0:31];
  integer done_cycle[0:31];

  initial begin
    integer tag;
    for (tag = 0; tag < 32; tag = tag + 1) begin
      done_seen[tag] = 1'b0;
      done_status[tag] = 3'd0;
    end
  end

  always @(posedge clk) begin
    cycle = cycle + 1;
    if (cpl_valid && rst_n) begin
      if (done_seen[cpl_tag]) begin
        $display("FAIL tag %0d completed twice", cpl_tag);
        errors = errors + 1;
      end
      done_seen[cpl_tag] = 1'b1;
      done_status[cpl_tag] = cpl_status;
      done_cycle[cpl_tag] = cycle;
    end
    if (cycle > WATCHDOG) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // =====================================================================
  // FAULT INJECTION
  // =====================================================================
  // Kind 1 holds the error output of one layer-1 butterfly high, which is what a residue mismatch
  // anywhere in that butterfly produces. The force starts at the first valid butterfly output at or
  // after the given cycle, because a table fill of up to fill_max cycles may delay the first row.
  integer core_fault_at = -1;
  integer core_fault_end = -1;

  always @(posedge clk) begin
    if (core_fault_at >= 0 && cycle >= core_fault_at && dut.u_core.first_out_valid) begin
      force dut.u_core.first_err[0] = 1'b1;
      core_fault_end = cycle + 40;
      core_fault_at  = -1;
    end
    if (core_fault_end >= 0 && cycle == core_fault_end) begin
      release dut.u_core.first_err[0];
      core_fault_end = -1;
    end
  end

  // =====================================================================
  // SCRIPT
  // =====================================================================
  task automatic wait_cycles(input integer count);
    repeat (count) @(posedge clk);
  endtask

  task automatic load_file(input integer ident, input integer base, input integer np);
    string name;
    reg [31:0] words[0:65535];
    integer row;
    integer lane;
    integer index;
    name = $sformatf("%s/%s_d%0d.hex", casedir, script, ident);
    $readmemh(name, words, 0, np * 4 * LANES - 1);
    for (row = 0; row < np * 4; row = row + 1) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        index = mem_index(limb_page(base, np, row / 4), row % 4, lane);
        mem_data[index] = words[row*LANES+lane];
        mem_poison[index] = 1'b0;
      end
    end
  endtask

  task automatic check_file(input integer ident, input integer base, input integer np);
    string name;
    reg [31:0] words[0:65535];
    integer row;
    integer lane;
    integer index;
    integer bad;
    bad = 0;
    name = $sformatf("%s/%s_d%0d.hex", casedir, script, ident);
    $readmemh(name, words, 0, np * 4 * LANES - 1);
    for (row = 0; row < np * 4; row = row + 1) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        index = mem_index(limb_page(base, np, row / 4), row % 4, lane);
        if (mem_data[index] !== words[row*LANES+lane] || mem_poison[index]) begin
          if (bad < 4) begin
            $display("FAIL d%0d word %0d: got %08x expected %08x", ident, row * LANES + lane,
                     mem_data[index], words[row*LANES+lane]);
          end
          bad = bad + 1;
        end
      end
    end
    if (bad != 0) begin
      $display("FAIL d%0d: %0d words wrong", ident, bad);
      errors = errors + 1;
    end else begin
      $display("checked d%0d (%0d words)", ident, np * 4 * LANES);
    end
  endtask

  task automatic load_table(input integer ident, input integer beats);
    string name;
    name = $sformatf("%s/%s_t%0d.hex", casedir, script, ident);
    $readmemh(name, host_table, ident * TABLE_BEATS * 16, ident * TABLE_BEATS * 16 + beats * 16 - 1);
  endtask

  task automatic multiply(input longint q, input integer base_a, input integer base_b,
                          input integer base_c, input integer np);
    integer row;
    integer lane;
    longint product;
    integer ia;
    integer ib;
    integer ic;
    for (row = 0; row < np * 4; row = row + 1) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        ia = mem_index(limb_page(base_a, np, row / 4), row % 4, lane);
        ib = mem_index(limb_page(base_b, np, row / 4), row % 4, lane);
        ic = mem_index(limb_page(base_c, np, row / 4), row % 4, lane);
        product = (longint'(mem_data[ia]) * longint'(mem_data[ib])) % q;
        mem_data[ic] = product[31:0];
        mem_poison[ic] = 1'b0;
      end
    end
  endtask

  task automatic issue(input integer opcode, input integer logn, input integer cnt,
                       input integer ctx, input integer tag, input longint q, input longint qinv,
                       input longint cnst, input integer table_id, input integer src,
                       input integer dst, input integer scr, input integer np,
                       input integer retry);
    reg [`LMF_UOP_W-1:0] uop;
    uop = '0;
    `LMF_UOP_CTX(uop) = ctx;
    `LMF_UOP_OP(uop) = opcode;
    `LMF_UOP_CNT(uop) = cnt;
    `LMF_UOP_LOGN(uop) = logn;
    `LMF_UOP_Q(uop) = q[31:0];
    `LMF_UOP_QINV(uop) = qinv[31:0];
    `LMF_UOP_CNST(uop) = cnst[31:0];
    `LMF_UOP_ADDR(uop) = table_id << 16;
    `LMF_UOP_QRES(uop) = q % 127;
    `LMF_UOP_CRES(uop) = cnst % 127;
    case (uop_upset_field)
      U_UOP_Q: `LMF_UOP_Q(uop) ^= 32'd1 << uop_upset_bit;
      U_UOP_CNST: `LMF_UOP_CNST(uop) ^= 32'd1 << uop_upset_bit;
      default: ;
    endcase
    uop_upset_field = -1;
    op_src[tag] = src;
    op_dst[tag] = dst;
    op_scr[tag] = scr;
    op_np[tag] = np;
    done_seen[tag] = 1'b0;
    @(negedge clk);
    iss_valid = 1'b1;
    iss_uop = uop;
    iss_tag = tag;
    iss_retry = retry;
    @(posedge clk);
    while (!iss_ready) @(posedge clk);
    issue_cycle[tag] = cycle;
    @(negedge clk);
    iss_valid = 1'b0;
  endtask

  task automatic wait_done(input integer tag, input integer status);
    while (!done_seen[tag]) @(posedge clk);
    if (done_status[tag] != status) begin
      $display("FAIL tag %0d completed with status %0d, expected %0d", tag, done_status[tag],
               status);
      errors = errors + 1;
    end else begin
      $display("tag %0d done, status %0d, %0d cycles", tag, status,
               done_cycle[tag] - issue_cycle[tag]);
    end
  endtask

  task automatic kill_after(input integer ctx, input integer delay);
    fork
      begin
        wait_cycles(delay);
        @(negedge clk);
        kill_valid = 1'b1;
        kill_ctx = ctx;
        @(posedge clk);
        while (!kill_ack) @(posedge clk);
        @(negedge clk);
        kill_valid = 1'b0;
        $display("kill of context %0d acknowledged", ctx);
      end
    join_none
  endtask

  // One bit of a constant register of the running slot is flipped in place, as a single upset.
  task automatic upset(input integer target, input integer bit_index, input integer delay);
    integer slot;
    if (target == U_UOP_Q || target == U_UOP_CNST) begin
      uop_upset_field = target;
      uop_upset_bit = bit_index;
      return;
    end
    wait_cycles(delay);
    @(negedge clk);
    slot = dut.u_ctrl.valid_reg[1] ? 1 : 0;
    case (target)
      U_Q: dut.u_ctrl.q_reg[slot] = dut.u_ctrl.q_reg[slot] ^ (32'd1 << bit_index);
      U_Q_RES: dut.u_ctrl.q_res_reg[slot] = dut.u_ctrl.q_res_reg[slot] ^ (7'd1 << bit_index);
      U_CNST: dut.u_ctrl.cnst_reg[slot] = dut.u_ctrl.cnst_reg[slot] ^ (32'd1 << bit_index);
      U_CNST_RES:
      dut.u_ctrl.cnst_res_reg[slot] = dut.u_ctrl.cnst_res_reg[slot] ^ (7'd1 << bit_index);
      default: begin
        $display("FAIL unknown upset target %0d", target);
        errors = errors + 1;
      end
    endcase
  endtask

  task automatic guard(input integer armed);
    integer page;
    for (page = 0; page < MODEL_PAGES; page = page + 1) begin
      page_readable[page] = 1'b0;
      page_writable[page] = 1'b0;
    end
    guard_armed = armed;
  endtask

  task automatic check_poison(input integer base, input integer np, input integer expect_any);
    integer row;
    integer lane;
    integer found;
    found = 0;
    for (row = 0; row < np * 4; row = row + 1) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (mem_poison[mem_index(limb_page(base, np, row / 4), row % 4, lane)]) found = found + 1;
      end
    end
    if ((found != 0) != (expect_any != 0)) begin
      $display("FAIL %0d poisoned words, expected %s", found, expect_any ? "some" : "none");
      errors = errors + 1;
    end
  endtask

  task automatic run_script();
    integer fd;
    integer command;
    longint field[0:15];
    integer count;
    integer index;
    fd = $fopen($sformatf("%s/%s.txt", casedir, script), "r");
    if (fd == 0) begin
      $display("FAIL no script in %s", casedir);
      errors = errors + 1;
      return;
    end
    command = -1;
    while (command != C_END) begin
      count = $fscanf(fd, "%d", command);
      if (count != 1) begin
        $display("FAIL script ends without END");
        errors = errors + 1;
        command = C_END;
      end
      case (command)
        C_LOAD, C_CHECK, C_TABLE, C_WAIT, C_KILL, C_FAULT, C_IDLE, C_TIMING, C_POISON,
        C_CHECKPOISON, C_MUL, C_ISSUE, C_UPSET, C_XLT_ERR, C_GUARD: begin
          for (index = 0; index < 16; index = index + 1) field[index] = 0;
        end
        default: ;
      endcase
      case (command)
        C_LOAD: begin
          count = $fscanf(fd, "%d %d %d", field[0], field[1], field[2]);
          load_file(field[0], field[1], field[2]);
        end
        C_TABLE: begin
          count = $fscanf(fd, "%d %d", field[0], field[1]);
          load_table(field[0], field[1]);
        end
        C_ISSUE: begin
          for (index = 0; index < 14; index = index + 1) count = $fscanf(fd, "%d", field[index]);
          issue(field[0], field[1], field[2], field[3], field[4], field[5], field[6], field[7],
                field[8], field[9], field[10], field[11], field[12], field[13]);
        end
        C_WAIT: begin
          count = $fscanf(fd, "%d %d", field[0], field[1]);
          wait_done(field[0], field[1]);
        end
        C_CHECK: begin
          count = $fscanf(fd, "%d %d %d", field[0], field[1], field[2]);
          check_file(field[0], field[1], field[2]);
        end
        C_MUL: begin
          count = $fscanf(fd, "%d %d %d %d %d", field[0], field[1], field[2], field[3], field[4]);
          multiply(field[0], field[1], field[2], field[3], field[4]);
        end
        C_KILL: begin
          count = $fscanf(fd, "%d %d", field[0], field[1]);
          kill_after(field[0], field[1]);
        end
        C_FAULT: begin
          count = $fscanf(fd, "%d %d", field[0], field[1]);
          case (field[0])
            1: core_fault_at = cycle + field[1];
            2: tw_uncorr_at = tw_reads + field[1];
            5: tw_flip_at = tw_reads + field[1];
            3: fill_fault = 1;
            4: wr_fault_at = wr_count + field[1];
            default: ;
          endcase
        end
        C_IDLE: begin
          count = $fscanf(fd, "%d", field[0]);
          wait_cycles(field[0]);
        end
        C_CLEARTAGS: begin
          slot_tag_valid[0] = 1'b0;
          slot_tag_valid[1] = 1'b0;
        end
        C_TIMING: begin
          count = $fscanf(fd, "%d %d %d", field[0], field[1], field[2]);
          if (field[1] == 0) begin
            $display("NTT65536 cold: %0d cycles", done_cycle[field[0]] - issue_cycle[field[0]]);
          end else begin
            $display("NTT65536 prefetched: %0d cycles",
                     done_cycle[field[0]] - issue_cycle[field[0]]);
          end
          if (done_cycle[field[0]] - issue_cycle[field[0]] > field[2]) begin
            $display("FAIL above the %0d-cycle target", field[2]);
            errors = errors + 1;
          end
        end
        C_POISON: begin
          count = $fscanf(fd, "%d %d %d", field[0], field[1], field[2]);
          mem_poison[mem_index(limb_page(field[0], 1, 0), field[1], field[2])] = 1'b1;
        end
        C_CHECKPOISON: begin
          count = $fscanf(fd, "%d %d %d", field[0], field[1], field[2]);
          check_poison(field[0], field[1], field[2]);
        end
        C_UPSET: begin
          count = $fscanf(fd, "%d %d %d", field[0], field[1], field[2]);
          upset(field[0], field[1], field[2]);
        end
        C_XLT_ERR: begin
          count = $fscanf(fd, "%d %d %d", field[0], field[1], field[2]);
          xlt_err_tag = field[0];
          xlt_err_opnd = field[1];
          xlt_err_left = field[2];
        end
        C_GUARD: begin
          count = $fscanf(fd, "%d", field[0]);
          guard(field[0]);
        end
        C_END: ;
        default: begin
          $display("FAIL unknown script command %0d", command);
          errors = errors + 1;
          command = C_END;
        end
      endcase
    end
    $fclose(fd);
  endtask

  initial begin
    if (!$value$plusargs("casedir=%s", casedir)) casedir = ".";
    // Icarus runs the lanes' arithmetic far slower, so it takes the short list of cases.
`ifdef VERILATOR
    script = "script";
`else
    script = "short";
`endif
    if ($value$plusargs("script=%s", script)) ;
    if ($value$plusargs("rd_stall=%d", rd_stall_pct)) ;
    if ($value$plusargs("wr_stall=%d", wr_stall_pct)) ;
    if ($value$plusargs("fill_min=%d", fill_min)) ;
    if ($value$plusargs("fill_max=%d", fill_max)) ;
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(5);
    run_script();
    wait_cycles(50);
    if (xlt_err_tag >= 0) begin
      $display("FAIL the scripted translation error was never answered");
      errors = errors + 1;
    end
    if (errors == 0) $display("PASS ntt bench, %0d cycles", cycle);
    else $display("FAIL ntt bench, %0d errors", errors);
    $finish;
  end

endmodule
