// Bench for the permutation unit: scratchpad and translation models and a script runner.
`include "lmf_defs.vh"

module perm_bench #(
    parameter LANES = 16,
    parameter WATCHDOG = 3000000
) ();

  localparam MODEL_PAGES = 1 << `LMF_PAGE_W;
  localparam WORDS = MODEL_PAGES * 4 * LANES;
  localparam LANE_W = `LMF_LANE_W;
  localparam ROW_BITS = LANES * LANE_W;
  localparam RD_LAT = `LMF_SPM_RD_LATENCY;
  localparam WR_LAT = `LMF_SPM_WR_LATENCY;
  localparam XLT_DEPTH = 16;
  localparam MAX_N = 65536;

  // script commands
  localparam C_END = 0;
  localparam C_LOAD = 1;
  localparam C_ISSUE = 2;
  localparam C_WAIT = 3;
  localparam C_CHECK = 4;
  localparam C_KILL = 5;
  localparam C_FAULT = 6;
  localparam C_IDLE = 7;
  localparam C_POISON = 8;
  localparam C_CHECKPOISON = 9;
  localparam C_COUNT = 10;
  localparam C_CLEARCOUNT = 11;
  localparam C_STALL = 12;
  localparam C_RESET = 13;
  localparam C_TIME = 14;
  localparam C_FILL = 15;
  localparam C_SUM = 16;
  localparam C_CORRUPT = 17;
  localparam C_ALLPOISON = 18;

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
  wire [           LANES*`LMF_PAGE_W-1:0] wr_lane_page;
  reg                                     wr_err = 1'b0;
  reg                                     kill_valid = 1'b0;
  reg  [                  `LMF_CTX_W-1:0] kill_ctx = '0;
  wire                                    kill_ack;

  lmf_perm_top #(
      .LANES(LANES)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .iss_valid        (iss_valid),
      .iss_ready        (iss_ready),
      .iss_uop          (iss_uop),
      .iss_tag          (iss_tag),
      .iss_retry        (iss_retry),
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
      .spm_rd_req_valid (rd_req_valid),
      .spm_rd_req_ready (rd_req_ready),
      .spm_rd_req_write (rd_req_write),
      .spm_rd_req_bank  (rd_req_bank),
      .spm_rd_req_page  (rd_req_page),
      .spm_rd_rsp_valid (rd_rsp_valid),
      .spm_rd_rsp_rdata (rd_rsp_rdata),
      .spm_wr_req_valid (wr_req_valid),
      .spm_wr_req_ready (wr_req_ready),
      .spm_wr_req_write (wr_req_write),
      .spm_wr_req_bank  (wr_req_bank),
      .spm_wr_req_page  (wr_req_page),
      .spm_wr_req_wen   (wr_req_wen),
      .spm_wr_req_wdata (wr_req_wdata),
      .perm_wr_lane_page(wr_lane_page),
      .spm_wr_err       (wr_err),
      .kill_valid       (kill_valid),
      .kill_ctx         (kill_ctx),
      .kill_ack         (kill_ack)
  );

  // KNOBS AND COUNTERS
  integer rd_stall_pct = 20;
  integer wr_stall_pct = 20;
  integer xlt_max_delay = 12;
  integer errors = 0;
  integer cycle = 0;
  integer conflicts = 0;
  string casedir;
  string script;

  // =====================================================================
  // SCRATCHPAD MODEL
  // =====================================================================
  bit [31:0] mem_data[0:WORDS-1];
  bit mem_poison[0:WORDS-1];
  bit mem_bad_residue[0:WORDS-1];
  int mem_writes[0:WORDS-1];
  bit page_open[0:MODEL_PAGES-1];  // destination pages of the running operation

  function automatic integer mem_index(input integer page, input integer bank, input integer lane);
    mem_index = (page * 4 + bank) * LANES + lane;
  endfunction

  reg [RD_LAT-1:0] rd_pipe_valid = '0;
  reg [`LMF_PAGE_W+1:0] rd_pipe_addr[0:RD_LAT-1];
  reg [WR_LAT-1:0] wr_pipe_err = '0;
  integer wr_count = 0;
  integer first_read = -1;
  integer last_write = 0;
  integer writes_total = 0;
  integer dropped_writes = 0;
  integer wr_fault_at = -1;
  reg rd_turn = 1'b0;

  // Grants are decided on the falling edge from the unit's registered requests. A read and a write
  // to the same bank take turns, as two ports of one bank do behind the arbiter.
  always @(negedge clk) begin
    reg rd_ok;
    reg wr_ok;
    rd_ok = (($urandom % 100) >= rd_stall_pct) && rst_n;
    wr_ok = (($urandom % 100) >= wr_stall_pct) && rst_n;
    if (rd_req_valid && wr_req_valid && rd_req_bank == wr_req_bank && rd_ok && wr_ok) begin
      rd_turn = !rd_turn;
      if (rd_turn) wr_ok = 1'b0;
      else rd_ok = 1'b0;
      conflicts = conflicts + 1;
    end
    rd_req_ready <= rd_ok;
    wr_req_ready <= wr_ok;
  end

  always @(posedge clk) begin
    integer stage;
    integer lane;
    integer index;
    integer page;
    reg [ROW_BITS-1:0] row;
    reg mismatch;
    if (!rst_n) begin
      rd_pipe_valid <= '0;
      rd_rsp_valid <= 1'b0;
      wr_pipe_err <= '0;
      wr_err <= 1'b0;
    end else begin
      // read port
      rd_rsp_valid <= rd_pipe_valid[RD_LAT-2];
      if (rd_pipe_valid[RD_LAT-2]) begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          index =
              mem_index(rd_pipe_addr[RD_LAT-2][`LMF_PAGE_W+1:2], rd_pipe_addr[RD_LAT-2][1:0], lane);
          row[lane*LANE_W+:LANE_W] = {
            mem_poison[index],
            7'(mem_data[index] % 127) ^ {6'd0, mem_poison[index] || mem_bad_residue[index]},
            mem_data[index]
          };
        end
        rd_rsp_rdata <= row;
      end else begin
        rd_rsp_rdata <= '0;
      end
      for (stage = RD_LAT - 1; stage > 0; stage = stage - 1) begin
        rd_pipe_valid[stage] <= rd_pipe_valid[stage-1];
        rd_pipe_addr[stage]  <= rd_pipe_addr[stage-1];
      end
      rd_pipe_valid[0] <= rd_req_valid && rd_req_ready;
      if (rd_req_valid && rd_req_ready && first_read < 0) first_read = cycle;
      rd_pipe_addr[0] <= {rd_req_page, rd_req_bank};
      if (rd_req_valid && rd_req_write) begin
        $display("FAIL read port asked to write");
        errors = errors + 1;
      end

      // write port with per-lane pages and the residue recheck
      mismatch = 1'b0;
      if (wr_req_valid && wr_req_ready) begin
        if (!wr_req_write) begin
          $display("FAIL write request without write");
          errors = errors + 1;
        end
        if (wr_req_wen != {LANES{1'b1}}) dropped_writes = dropped_writes + 1;
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          if (!wr_req_wen[lane]) continue;
          page  = wr_lane_page[lane*`LMF_PAGE_W+:`LMF_PAGE_W];
          index = mem_index(page, wr_req_bank, lane);
          if (!page_open[page]) begin
            $display("FAIL write to page %0d, which is no destination of the operation", page);
            errors = errors + 1;
          end
          mem_data[index] = wr_req_wdata[lane*LANE_W+:32];
          mem_poison[index] = wr_req_wdata[lane*LANE_W+39];
          mem_bad_residue[index] = 1'b0;
          mem_writes[index] = mem_writes[index] + 1;
          writes_total = writes_total + 1;
          if (!wr_req_wdata[lane*LANE_W+39]
              && (wr_req_wdata[lane*LANE_W+:32] % 127) != wr_req_wdata[lane*LANE_W+32+:7]) begin
            mismatch = 1'b1;
          end
        end
        if (wr_count == wr_fault_at) mismatch = 1'b1;
        last_write = cycle;
        wr_count   = wr_count + 1;
      end
      wr_pipe_err <= {wr_pipe_err[WR_LAT-2:0], mismatch};
      wr_err <= wr_pipe_err[WR_LAT-2];
    end
  end

  // =====================================================================
  // TRANSLATION MODEL
  // =====================================================================
  integer op_src[0:31];
  integer op_src1[0:31];
  integer op_dst[0:31];
  integer op_np[0:31];
  integer xlt_queue_time[0:XLT_DEPTH-1];
  reg [`LMF_BLOCK_PAGES*`LMF_PAGE_W-1:0] xlt_queue_pages[0:XLT_DEPTH-1];
  reg xlt_queue_err[0:XLT_DEPTH-1];
  integer xlt_head = 0;
  integer xlt_tail = 0;
  integer xlt_count = 0;
  integer xlt_answers = 0;
  integer xlt_fault_at = -1;

  // Pages of a limb are scattered inside its range, so a wrong page index shows up in the data.
  function automatic integer limb_page(input integer base, input integer np, input integer index);
    limb_page = base + ((index ^ 'h2b) & (np - 1));
  endfunction

  always @(negedge clk) begin
    xlt_req_ready <= (xlt_count < XLT_DEPTH - 1) && (($urandom % 4) != 0) && rst_n;
  end

  always @(posedge clk) begin
    integer base;
    integer page;
    integer np;
    reg [`LMF_BLOCK_PAGES*`LMF_PAGE_W-1:0] pages;
    xlt_rsp_valid <= 1'b0;
    xlt_rsp_err   <= 1'b0;
    if (!rst_n) begin
      xlt_head  = 0;
      xlt_tail  = 0;
      xlt_count = 0;
    end else begin
      if (xlt_req_valid && xlt_req_ready) begin
        np = op_np[xlt_req_tag];
        case (xlt_req_opnd)
          `LMF_OPND_SRC0: base = op_src[xlt_req_tag];
          `LMF_OPND_SRC1: begin
            base = op_src1[xlt_req_tag];
            if (xlt_req_limb != 0) begin
              $display("FAIL translation of limb %0d of the exponent handle", xlt_req_limb);
              errors = errors + 1;
            end
          end
          `LMF_OPND_DST:  base = op_dst[xlt_req_tag];
          default: begin
            base = 0;
            $display("FAIL translation of operand %0d", xlt_req_opnd);
            errors = errors + 1;
          end
        endcase
        base  = base + xlt_req_limb * np;
        pages = '0;
        for (page = 0; page < `LMF_BLOCK_PAGES; page = page + 1) begin
          if (xlt_req_block * 8 + page < np) begin
            pages[page*`LMF_PAGE_W+:`LMF_PAGE_W] = limb_page(base, np, xlt_req_block * 8 + page);
          end
        end
        if (xlt_req_block * 8 >= np) begin
          $display("FAIL translation of block %0d of a %0d-page limb", xlt_req_block, np);
          errors = errors + 1;
        end
        xlt_queue_pages[xlt_tail] = pages;
        xlt_queue_err[xlt_tail] = (xlt_answers + xlt_count == xlt_fault_at);
        xlt_queue_time[xlt_tail] = cycle + 2 + ($urandom % xlt_max_delay);
        xlt_tail = (xlt_tail + 1) % XLT_DEPTH;
        xlt_count = xlt_count + 1;
      end
      if (xlt_count > 0 && cycle >= xlt_queue_time[xlt_head]) begin
        xlt_rsp_valid <= 1'b1;
        xlt_rsp_pages <= xlt_queue_err[xlt_head] ? '0 : xlt_queue_pages[xlt_head];
        xlt_rsp_err   <= xlt_queue_err[xlt_head];
        xlt_head = (xlt_head + 1) % XLT_DEPTH;
        xlt_count = xlt_count - 1;
        xlt_answers = xlt_answers + 1;
      end
    end
  end

  // =====================================================================
  // COMPLETIONS
  // =====================================================================
  reg done_seen[0:31];
  reg issued[0:31];
  reg [2:0] done_status[0:31];
  integer issue_cycle[0:31];
  integer done_cycle[0:31];

  initial begin
    integer tag;
    for (tag = 0; tag < 32; tag = tag + 1) begin
      done_seen[tag] = 1'b0;
      issued[tag] = 1'b0;
      done_status[tag] = 3'd0;
    end
  end

  always @(posedge clk) begin
    cycle = cycle + 1;
    if (cpl_valid && rst_n) begin
      if (!issued[cpl_tag]) begin
        $display("FAIL completion of tag %0d, which is not in the unit", cpl_tag);
        errors = errors + 1;
      end
      issued[cpl_tag] = 1'b0;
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
  // UPSETS
  // =====================================================================
  // A lane upset flips one point of the negation (unit 0) or the subtraction (unit 1) of a lane
  // below UPSET_LANES. It is armed by the script and lands on the first live word after its delay,
  // while the script goes on.
  localparam UPSET_LANES = 16;
  localparam FIRST_META_W = 1 + `LMF_PERM_PIDX_W(LANES) + `LMF_LANE_W;
  localparam SECOND_META_W = 1 + `LMF_PERM_PIDX_W(LANES);

  event   upset_request;
  integer upset_lane;
  integer upset_unit;
  integer upset_point;
  integer upset_delay;
  integer net_fault_from = -1;
  integer tag_fault_from = -1;
  integer tag_fault_bit;

  genvar upset_index;
  generate
    for (
        upset_index = 0; upset_index < UPSET_LANES; upset_index = upset_index + 1
    ) begin : g_negate_upset
      `define UPSET_TARGET dut.u_comb.g_lane[upset_index].u_negate
      `define UPSET_CHECKER u_lmf_modsub_chk
      `define UPSET_STAGES 1
      `define UPSET_META_WIDTH FIRST_META_W
      `include "lmf_modadd_upset.svh"
      `undef UPSET_META_WIDTH
      `undef UPSET_STAGES
      `undef UPSET_CHECKER
      `undef UPSET_TARGET
      always @(upset_request) begin
        if (upset_lane == upset_index && upset_unit == 0) begin
          repeat (upset_delay) @(negedge clk);
          upset(upset_point, 1'b1);
        end
      end
    end

    for (
        upset_index = 0; upset_index < UPSET_LANES; upset_index = upset_index + 1
    ) begin : g_subtract_upset
      `define UPSET_TARGET dut.u_comb.g_lane[upset_index].u_subtract
      `define UPSET_CHECKER u_lmf_modsub_chk
      `define UPSET_STAGES 1
      `define UPSET_META_WIDTH SECOND_META_W
      `include "lmf_modadd_upset.svh"
      `undef UPSET_META_WIDTH
      `undef UPSET_STAGES
      `undef UPSET_CHECKER
      `undef UPSET_TARGET
      always @(upset_request) begin
        if (upset_lane == upset_index && upset_unit == 1) begin
          repeat (upset_delay) @(negedge clk);
          upset(upset_point, 1'b1);
        end
      end
    end
  endgenerate

  // The network fault holds one lane of the network stuck for 40 cycles.
  always @(negedge clk) begin
    if (net_fault_from >= 0 && cycle == net_fault_from) begin
      force dut.net_lanes[3] = 1'b1;
    end
    if (net_fault_from >= 0 && cycle == net_fault_from + 40) begin
      release dut.net_lanes[3];
      net_fault_from = -1;
    end
  end

  // A tag upset flips one sign, page or parity bit of a lane in the network's output register, on
  // the first live AUTO_COEF row after its delay.
  localparam SLOT_W = `LMF_LANE_W + `LMF_PERM_TAG_W(LANES);

  always @(posedge clk) begin
    #1;
    if (tag_fault_from >= 0 && cycle >= tag_fault_from && dut.u_net.valid_reg && dut.op_coef) begin
      dut.u_net.lanes_reg[tag_fault_bit] = !dut.u_net.lanes_reg[tag_fault_bit];
      tag_fault_from = -1;
    end
  end

  // =====================================================================
  // SCRIPT
  // =====================================================================
  bit just_released = 1'b0;

  task automatic wait_cycles(input integer count);
    repeat (count) @(posedge clk);
  endtask

  task automatic load_file(input integer ident, input integer base, input integer np);
    reg [31:0] words[0:MAX_N-1];
    integer word;
    $readmemh($sformatf("%s/%s_d%0d.hex", casedir, script, ident), words, 0, np * 4 * LANES - 1);
    for (word = 0; word < np * 4 * LANES; word = word + 1) begin
      mem_data[limb_word(base, np, word)]   = words[word];
      mem_poison[limb_word(base, np, word)] = 1'b0;
      mem_bad_residue[limb_word(base, np, word)] = 1'b0;
    end
  endtask

  function automatic integer limb_word(input integer base, input integer np, input integer word);
    integer row;
    row = word / LANES;
    limb_word = mem_index(limb_page(base, np, row / 4), row % 4, word % LANES);
  endfunction

  task automatic check_file(input integer ident, input integer base, input integer np);
    reg [31:0] words[0:MAX_N-1];
    integer word;
    integer bad;
    integer index;
    bad = 0;
    $readmemh($sformatf("%s/%s_d%0d.hex", casedir, script, ident), words, 0, np * 4 * LANES - 1);
    for (word = 0; word < np * 4 * LANES; word = word + 1) begin
      index = limb_word(base, np, word);
      if (mem_data[index] !== words[word] || mem_poison[index]) begin
        if (bad < 4) begin
          $display("FAIL d%0d word %0d: got %08x expected %08x", ident, word, mem_data[index],
                   words[word]);
        end
        bad = bad + 1;
      end
    end
    if (bad != 0) begin
      $display("FAIL d%0d: %0d words wrong", ident, bad);
      errors = errors + 1;
    end
  endtask

  task automatic check_sum(input integer base, input integer np, input longint expected);
    longint total;
    longint weight;
    integer word;
    total = 0;
    for (word = 0; word < np * 4 * LANES; word = word + 1) begin
      weight = (longint'(word) * 64'h9e3779b97f4a7c15 + 1) | 1;
      total  = total + longint'(mem_data[limb_word(base, np, word)]) * weight;
      if (mem_poison[limb_word(base, np, word)]) total = total ^ 64'h1;
    end
    if (total != expected) begin
      $display("FAIL weighted sum %016x, expected %016x", total, expected);
      errors = errors + 1;
    end
  endtask

  task automatic fill(input integer base, input integer np, input integer limbs);
    integer word;
    for (word = 0; word < limbs * np * 4 * LANES; word = word + 1) begin
      mem_data[limb_word(base, np, word)]   = 32'hdeadbeef;
      mem_poison[limb_word(base, np, word)] = 1'b0;
      mem_bad_residue[limb_word(base, np, word)] = 1'b0;
    end
  endtask

  task automatic check_all_poison(input integer base, input integer np, input integer limbs);
    integer word;
    integer clean;
    clean = 0;
    for (word = 0; word < limbs * np * 4 * LANES; word = word + 1) begin
      if (!mem_poison[limb_word(base, np, word)]) clean = clean + 1;
    end
    if (clean != 0) begin
      $display("FAIL %0d of %0d destination words not poisoned", clean, limbs * np * 4 * LANES);
      errors = errors + 1;
    end
  endtask

  task automatic clear_counts(input integer base, input integer np, input integer limbs);
    integer word;
    for (word = 0; word < limbs * np * 4 * LANES; word = word + 1) begin
      mem_writes[limb_word(base, np, word)] = 0;
    end
    writes_total = 0;
  endtask

  // Every word of the destination run is written exactly once, and nothing else is written.
  task automatic check_counts(input integer base, input integer np, input integer limbs);
    integer word;
    integer bad;
    integer total;
    bad   = 0;
    total = writes_total;
    for (word = 0; word < limbs * np * 4 * LANES; word = word + 1) begin
      if (mem_writes[limb_word(base, np, word)] != 1) begin
        if (bad < 4) begin
          $display("FAIL word %0d written %0d times", word, mem_writes[limb_word(base, np, word)]);
        end
        bad = bad + 1;
      end
    end
    if (bad != 0 || total != limbs * np * 4 * LANES) begin
      $display("FAIL %0d words not written once, %0d writes for %0d words", bad, total,
               limbs * np * 4 * LANES);
      errors = errors + 1;
    end
  endtask

  task automatic check_poison(input integer base, input integer np, input integer word);
    integer found;
    integer index;
    found = 0;
    for (index = 0; index < np * 4 * LANES; index = index + 1) begin
      if (mem_poison[limb_word(base, np, index)]) found = found + 1;
    end
    if (!mem_poison[limb_word(base, np, word)] || found == 0 || found > 2) begin
      $display("FAIL poison: word %0d %s, %0d poisoned words", word, mem_poison[limb_word(
               base, np, word)] ? "poisoned" : "clean", found);
      errors = errors + 1;
    end
  endtask

  task automatic issue(input integer opcode, input integer logn, input integer cnt,
                       input integer ctx, input integer tag, input longint q, input longint imm,
                       input integer src, input integer dst, input integer np, input integer retry,
                       input integer src1);
    reg [`LMF_UOP_W-1:0] uop;
    integer page;
    uop = '0;
    `LMF_UOP_CTX(uop) = ctx;
    `LMF_UOP_OP(uop) = opcode;
    `LMF_UOP_CNT(uop) = cnt;
    `LMF_UOP_LOGN(uop) = logn;
    `LMF_UOP_DST(uop) = 8'h40;
    `LMF_UOP_SRC0(uop) = 8'h20;
    `LMF_UOP_SRC1(uop) = 8'h60;
    `LMF_UOP_Q(uop) = q[31:0];
    `LMF_UOP_IMM(uop) = imm[31:0];
    op_src[tag] = src;
    op_src1[tag] = src1;
    op_dst[tag] = dst;
    op_np[tag] = np;
    for (page = 0; page < MODEL_PAGES; page = page + 1) begin
      page_open[page] = (page >= dst) && (page < dst + (cnt + 1) * np);
    end
    done_seen[tag] = 1'b0;
    issued[tag] = 1'b1;
    first_read = -1;
    if (!just_released) @(negedge clk);
    just_released = 1'b0;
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
    end
  endtask

  task automatic kill_after(input integer ctx, input integer delay, input integer hold);
    fork
      begin
        wait_cycles(delay);
        @(negedge clk);
        kill_valid = 1'b1;
        kill_ctx   = ctx;
        @(posedge clk);
        while (!kill_ack) @(posedge clk);
        wait_cycles(hold);
        while (!kill_ack) @(posedge clk);
        @(negedge clk);
        kill_valid = 1'b0;
      end
    join_none
  endtask

  // The unit is reset in mid-operation. Its operation never completes, and the next command is
  // offered in the first cycle after the reset.
  task automatic reset_unit(input integer delay, input integer length);
    integer tag;
    wait_cycles(delay);
    @(negedge clk);
    rst_n = 1'b0;
    iss_valid = 1'b0;
    wait_cycles(length);
    for (tag = 0; tag < 32; tag = tag + 1) issued[tag] = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    just_released = 1'b1;
  endtask

  task automatic run_script();
    integer fd;
    integer command;
    longint field[0:15];
    integer count;
    integer index;
    fd = $fopen($sformatf("%s/%s.txt", casedir, script), "r");
    if (fd == 0) begin
      $display("FAIL no script %s in %s", script, casedir);
      errors = errors + 1;
      return;
    end
    command = -1;
    while (command != C_END) begin
      count = $fscanf(fd, "%d", command);
      if (count != 1) begin
        $display("FAIL script ends without END");
        errors  = errors + 1;
        command = C_END;
      end
      for (index = 0; index < 16; index = index + 1) field[index] = 0;
      case (command)
        C_LOAD: begin
          count = $fscanf(fd, "%d %d %d", field[0], field[1], field[2]);
          load_file(field[0], field[1], field[2]);
        end
        C_ISSUE: begin
          for (index = 0; index < 12; index = index + 1) count = $fscanf(fd, "%d", field[index]);
          issue(field[0], field[1], field[2], field[3], field[4], field[5], field[6], field[7],
                field[8], field[9], field[10], field[11]);
        end
        C_WAIT: begin
          count = $fscanf(fd, "%d %d", field[0], field[1]);
          wait_done(field[0], field[1]);
        end
        C_CHECK: begin
          count = $fscanf(fd, "%d %d %d", field[0], field[1], field[2]);
          check_file(field[0], field[1], field[2]);
        end
        C_KILL: begin
          count = $fscanf(fd, "%d %d %d", field[0], field[1], field[2]);
          kill_after(field[0], field[1], field[2]);
        end
        C_FAULT: begin
          count = $fscanf(fd, "%d %d %d %d %d", field[0], field[1], field[2], field[3], field[4]);
          case (field[0])
            1: begin
              if (field[2] >= UPSET_LANES || field[3] > 1) begin
                $display("FAIL no upset task for lane %0d unit %0d", field[2], field[3]);
                errors = errors + 1;
              end
              upset_delay = field[1];
              upset_lane  = field[2];
              upset_unit  = field[3];
              upset_point = field[4];
              ->upset_request;
            end
            2: wr_fault_at = wr_count + field[1];
            3: xlt_fault_at = xlt_answers + xlt_count + field[1];
            4: net_fault_from = cycle + field[1];
            5: begin
              tag_fault_from = cycle + field[1];
              tag_fault_bit  = field[2] * SLOT_W + `LMF_LANE_W + field[3];
            end
            default: ;
          endcase
        end
        C_IDLE: begin
          count = $fscanf(fd, "%d", field[0]);
          wait_cycles(field[0]);
        end
        C_POISON: begin
          count = $fscanf(fd, "%d %d %d", field[0], field[1], field[2]);
          mem_poison[limb_word(field[0], field[1], field[2])] = 1'b1;
        end
        C_CORRUPT: begin
          count = $fscanf(fd, "%d %d %d", field[0], field[1], field[2]);
          mem_bad_residue[limb_word(field[0], field[1], field[2])] = 1'b1;
        end
        C_ALLPOISON: begin
          count = $fscanf(fd, "%d %d %d", field[0], field[1], field[2]);
          check_all_poison(field[0], field[1], field[2]);
        end
        C_CHECKPOISON: begin
          count = $fscanf(fd, "%d %d %d", field[0], field[1], field[2]);
          check_poison(field[0], field[1], field[2]);
        end
        C_COUNT: begin
          count = $fscanf(fd, "%d %d %d", field[0], field[1], field[2]);
          check_counts(field[0], field[1], field[2]);
        end
        C_CLEARCOUNT: begin
          count = $fscanf(fd, "%d %d %d", field[0], field[1], field[2]);
          clear_counts(field[0], field[1], field[2]);
        end
        C_STALL: begin
          count = $fscanf(fd, "%d %d %d", field[0], field[1], field[2]);
          rd_stall_pct = field[0];
          wr_stall_pct = field[1];
          xlt_max_delay = field[2];
        end
        C_RESET: begin
          count = $fscanf(fd, "%d %d", field[0], field[1]);
          reset_unit(field[0], field[1]);
        end
        C_TIME: begin
          count = $fscanf(fd, "%d %d", field[0], field[1]);
          $display(
              "timing: tag %0d, %0d rows, %0d cycles issue to completion, %0d from first read to last write",
              field[0], field[1], done_cycle[field[0]] - issue_cycle[field[0]],
              last_write - first_read);
        end
        C_FILL: begin
          count = $fscanf(fd, "%d %d %d", field[0], field[1], field[2]);
          fill(field[0], field[1], field[2]);
        end
        C_SUM: begin
          count = $fscanf(fd, "%d %d %d %d", field[0], field[1], field[2], field[3]);
          check_sum(field[0], field[1], {field[2][31:0], field[3][31:0]});
        end
        C_END: ;
        default: begin
          $display("FAIL unknown script command %0d", command);
          errors  = errors + 1;
          command = C_END;
        end
      endcase
    end
    $fclose(fd);
  endtask

  initial begin
    if (!$value$plusargs("casedir=%s", casedir)) casedir = ".";
    // Icarus runs the per-lane logic far slower, so it takes the short list of cases.
`ifdef VERILATOR
    script = "script";
`else
    script = "short";
`endif
    if ($value$plusargs("script=%s", script));
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(5);
    run_script();
    wait_cycles(50);
    if (errors == 0)
      $display("PASS perm bench, %0d cycles, %0d bank conflicts, %0d writes with dropped lanes",
               cycle, conflicts, dropped_writes);
    else $display("FAIL perm bench, %0d errors", errors);
    $finish;
  end

endmodule
