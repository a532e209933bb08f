// Binds and retires timed so that the bind and release lanes of the memory manager meet on one version.
`include "lmf_defs.vh"

module tb_mmu_lanes;

  localparam NAME = "tb_mmu_lanes";
  localparam PAGES = 128;
  localparam LANES = 64;
  localparam PORTS = 6;
  localparam SLOTS = 32;
  localparam WATCHDOG_CYCLES = 400000;
  localparam LOGN = 10;  // four pages per limb at 64 lanes
  localparam LIMB_PAGES = 4;
  localparam CTX_A = 3;
  localparam CTX_B = 12;
  localparam PEAK_A = 64;
  localparam PEAK_B = 56;
  localparam MV = 512;  // model versions
  localparam QDEPTH = 64;
  localparam NONE = -1;
  localparam SPREAD = 4;  // retire offsets tried on each side of the meeting offset
  localparam CASES = 9;

  localparam [7:0] OP_NOP = 8'h00, OP_FREE = 8'h02, OP_ADD = 8'h10, OP_COPY = 8'h17, OP_LOAD = 8'h50,
      OP_STORE = 8'h51;
  localparam OPND_SRC0 = 0, OPND_SRC1 = 1, OPND_DST = 3;

  // model version states
  localparam V_WRITING = 0;
  localparam V_COMMITTED = 1;
  localparam V_DISCARDED = 2;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  integer cycle = 0;
  integer errors = 0;
  integer seed = 11;
  integer trace = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL %0s: watchdog at cycle %0d", NAME, cycle);
      $finish;
    end
  end

  // DUT
  reg bind_valid = 0;
  reg [`LMF_TAG_W-1:0] bind_tag = 0;
  reg [`LMF_UOP_W-1:0] bind_uop = 0;
  reg rsv_req_valid = 0;
  reg [`LMF_TAG_W-1:0] rsv_req_tag = 0;
  reg ret_valid = 0;
  reg [`LMF_TAG_W-1:0] ret_tag = 0;
  reg ret_commit = 0;
  reg [PORTS-1:0] xlt_req_valid = 0;
  reg [PORTS*`LMF_TAG_W-1:0] xlt_req_tag = 0;
  reg [PORTS*`LMF_OPND_W-1:0] xlt_req_opnd = 0;
  reg [PORTS*`LMF_CNT_W-1:0] xlt_req_limb = 0;
  reg [PORTS*`LMF_BLOCK_IDX_W-1:0] xlt_req_block = 0;
  reg adm_req_valid = 0;
  reg [`LMF_CTX_W-1:0] adm_req_ctx = 0;
  reg [11:0] adm_req_pages = 0;
  reg jrel_valid = 0;
  reg [`LMF_CTX_W-1:0] jrel_ctx = 0;
  reg kill_valid = 0;
  reg [`LMF_CTX_W-1:0] kill_ctx = 0;
  reg own_req_valid = 0;
  reg [`LMF_PAGE_W-1:0] own_req_page = 0;

  wire [`LMF_TAG_W-1:0] bound_tag;
  wire [`LMF_FAULT_W-1:0] bind_err_code;
  wire bind_ready, bound_valid, bind_err, rsv_req_ready, rsv_rsp_valid, rsv_rsp_fit, rsv_rsp_final;
  wire [PORTS-1:0] xlt_req_ready, xlt_rsp_valid, xlt_rsp_err;
  wire [PORTS*8*`LMF_PAGE_W-1:0] xlt_rsp_pages;
  wire adm_req_ready, jrel_ready, jrel_done, kill_ack;
  wire own_rsp_valid, own_rsp_committed, own_rsp_owned;
  wire [`LMF_CTX_W-1:0] own_rsp_ctx;
  wire flt_valid, fatal;
  wire [`LMF_CTX_W-1:0] flt_ctx;
  wire [`LMF_FAULT_W-1:0] flt_code;
  wire [31:0] flt_info;
  wire [11:0] free_pages;

  lmf_mmu_top #(
      .PAGES(PAGES),
      .LANES(LANES)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .bind_valid       (bind_valid),
      .bind_ready       (bind_ready),
      .bind_tag         (bind_tag),
      .bind_uop         (bind_uop),
      .bound_valid      (bound_valid),
      .bound_tag        (bound_tag),
      .bind_err         (bind_err),
      .bind_err_code    (bind_err_code),
      .rsv_req_valid    (rsv_req_valid),
      .rsv_req_ready    (rsv_req_ready),
      .rsv_req_tag      (rsv_req_tag),
      .rsv_rsp_valid    (rsv_rsp_valid),
      .rsv_rsp_fit      (rsv_rsp_fit),
      .rsv_rsp_final    (rsv_rsp_final),
      .ret_valid        (ret_valid),
      .ret_tag          (ret_tag),
      .ret_commit       (ret_commit),
      .xlt_req_valid    (xlt_req_valid),
      .xlt_req_ready    (xlt_req_ready),
      .xlt_req_tag      (xlt_req_tag),
      .xlt_req_opnd     (xlt_req_opnd),
      .xlt_req_limb     (xlt_req_limb),
      .xlt_req_block    (xlt_req_block),
      .xlt_rsp_valid    (xlt_rsp_valid),
      .xlt_rsp_pages    (xlt_rsp_pages),
      .xlt_rsp_err      (xlt_rsp_err),
      .adm_req_valid    (adm_req_valid),
      .adm_req_ready    (adm_req_ready),
      .adm_req_ctx      (adm_req_ctx),
      .adm_req_pages    (adm_req_pages),
      .jrel_valid       (jrel_valid),
      .jrel_ready       (jrel_ready),
      .jrel_ctx         (jrel_ctx),
      .jrel_done        (jrel_done),
      .kill_valid       (kill_valid),
      .kill_ctx         (kill_ctx),
      .kill_ack         (kill_ack),
      .own_req_valid    (own_req_valid),
      .own_req_page     (own_req_page),
      .own_rsp_valid    (own_rsp_valid),
      .own_rsp_ctx      (own_rsp_ctx),
      .own_rsp_committed(own_rsp_committed),
      .own_rsp_owned    (own_rsp_owned),
      .flt_valid        (flt_valid),
      .flt_ctx          (flt_ctx),
      .flt_code         (flt_code),
      .flt_info         (flt_info),
      .fatal            (fatal),
      .free_pages       (free_pages)
  );

  // MODEL: VERSIONS AND PAGES
  integer mv_live[0:MV-1];
  integer mv_ctx[0:MV-1];
  integer mv_refs[0:MV-1];
  integer mv_state[0:MV-1];
  integer mv_alloc[0:MV-1];
  integer mv_page[0:MV*LIMB_PAGES-1];
  integer mv_free_stack[0:MV-1];
  integer mv_free_top;
  integer page_owner[0:PAGES-1];
  integer live_pages = 0;

  // MODEL: HANDLES, ONE WORD PAIR PER CONTEXT AND HANDLE
  integer h_latest[0:16*256-1];
  integer h_committed[0:16*256-1];

  // MODEL: WINDOW SLOTS
  integer sl_busy[0:SLOTS-1];
  integer sl_cx[0:SLOTS-1];
  integer sl_op[0:SLOTS-1];
  integer sl_src0[0:SLOTS-1];
  integer sl_src1[0:SLOTS-1];
  integer sl_dst[0:SLOTS-1];
  integer sl_v0[0:SLOTS-1];
  integer sl_v1[0:SLOTS-1];
  integer sl_vd[0:SLOTS-1];
  integer sl_err[0:SLOTS-1];  // expected bind error
  integer sl_bound[0:SLOTS-1];
  integer sl_retired[0:SLOTS-1];
  integer sl_take_at[0:SLOTS-1];
  integer sl_bound_at[0:SLOTS-1];
  integer sl_ret_at[0:SLOTS-1];
  integer next_tag = 0;

  // PORT QUEUES
  // The bind and retire ports are driven from queues, each entry with the edge at which it may be
  // sampled first, so that a bind and a retire can be placed a fixed number of cycles apart.
  integer bq_tag[0:QDEPTH-1];
  reg [`LMF_UOP_W-1:0] bq_uop[0:QDEPTH-1];
  integer bq_due[0:QDEPTH-1];
  integer bq_head = 0, bq_tail = 0;
  integer rq_tag[0:QDEPTH-1];
  integer rq_commit[0:QDEPTH-1];
  integer rq_due[0:QDEPTH-1];
  integer rq_head = 0, rq_tail = 0;

  integer i, j;
  integer lim_pages = PAGES, lim_versions = MV, lim_handles = 256;

  // UTILITIES
  task fail(input [8*120-1:0] what);
    begin
      errors = errors + 1;
      if (errors < 40) $display("ERROR cycle %0d: %0s", cycle, what);
    end
  endtask

  function [`LMF_UOP_W-1:0] make_uop(input integer ctx, input integer op, input integer dst, input integer s0,
                                     input integer s1);
    reg [`LMF_UOP_W-1:0] u;
    begin
      u = 0;
      u[`LMF_UOP_CTX_LSB+:`LMF_CTX_W] = ctx;
      u[`LMF_UOP_OP_LSB+:`LMF_OP_W] = op;
      u[`LMF_UOP_LOGN_LSB+:`LMF_LOGN_W] = LOGN;
      u[`LMF_UOP_DST_LSB+:`LMF_HANDLE_W] = dst;
      u[`LMF_UOP_SRC0_LSB+:`LMF_HANDLE_W] = s0;
      u[`LMF_UOP_SRC1_LSB+:`LMF_HANDLE_W] = s1;
      u[`LMF_UOP_Q_LSB+:32] = 32'h7fff_c001;
      make_uop = u;
    end
  endfunction

  function integer reads0(input integer op);
    reads0 = (op == OP_STORE) || (op == OP_COPY) || (op == OP_ADD);
  endfunction

  function integer reads1(input integer op);
    reads1 = (op == OP_ADD);
  endfunction

  function integer writes(input integer op);
    writes = (op == OP_LOAD) || (op == OP_COPY) || (op == OP_ADD);
  endfunction

  // MODEL VERSION BOOKKEEPING
  function integer mv_new(input integer cx);
    integer v;
    begin
      v = mv_free_stack[mv_free_top-1];
      mv_free_top = mv_free_top - 1;
      mv_live[v] = 1;
      mv_ctx[v] = cx;
      mv_refs[v] = 2;
      mv_state[v] = V_WRITING;
      mv_alloc[v] = 0;
      mv_new = v;
    end
  endfunction

  task mv_drop(input integer v);
    integer e;
    begin
      if (v != NONE) begin
        if (!mv_live[v] || (mv_refs[v] <= 0)) fail("model reference underflow");
        mv_refs[v] = mv_refs[v] - 1;
        if (mv_refs[v] == 0) begin
          if (mv_alloc[v]) begin
            for (e = 0; e < LIMB_PAGES; e = e + 1) page_owner[mv_page[v*LIMB_PAGES+e]] = NONE;
            live_pages = live_pages - LIMB_PAGES;
          end
          mv_live[v] = 0;
          mv_free_stack[mv_free_top] = v;
          mv_free_top = mv_free_top + 1;
        end
      end
    end
  endtask

  task mv_hold(input integer v);
    begin
      if (!mv_live[v]) fail("model binds a dead version");
      mv_refs[v] = mv_refs[v] + 1;
    end
  endtask

  function integer used_pages(input integer cx);
    integer p, n;
    begin
      n = 0;
      for (p = 0; p < lim_pages; p = p + 1) if ((page_owner[p] != NONE) && (mv_ctx[page_owner[p]] == cx)) n = n + 1;
      used_pages = n;
    end
  endfunction

  function integer live_of(input integer cx);
    integer v, n;
    begin
      n = 0;
      for (v = 0; v < lim_versions; v = v + 1) if (mv_live[v] && (mv_ctx[v] == cx)) n = n + 1;
      live_of = n;
    end
  endfunction

  // BIND AT THE TRANSFER, IN PROGRAM ORDER
  task model_bind(input integer s, input [`LMF_UOP_W-1:0] uop);
    integer cx, op, base, old;
    begin
      cx = uop[`LMF_UOP_CTX_LSB+:`LMF_CTX_W];
      op = uop[`LMF_UOP_OP_LSB+:`LMF_OP_W];
      base = cx * 256;
      sl_cx[s] = cx;
      sl_op[s] = op;
      sl_src0[s] = uop[`LMF_UOP_SRC0_LSB+:`LMF_HANDLE_W];
      sl_src1[s] = uop[`LMF_UOP_SRC1_LSB+:`LMF_HANDLE_W];
      sl_dst[s] = uop[`LMF_UOP_DST_LSB+:`LMF_HANDLE_W];
      sl_v0[s] = NONE;
      sl_v1[s] = NONE;
      sl_vd[s] = NONE;
      sl_err[s] = 0;
      if (reads0(op) && (h_latest[base+sl_src0[s]] == NONE)) sl_err[s] = 1;
      if (reads1(op) && (h_latest[base+sl_src1[s]] == NONE)) sl_err[s] = 1;
      if (!sl_err[s]) begin
        if (reads0(op)) begin
          sl_v0[s] = h_latest[base+sl_src0[s]];
          mv_hold(sl_v0[s]);
        end
        if (reads1(op)) begin
          sl_v1[s] = h_latest[base+sl_src1[s]];
          mv_hold(sl_v1[s]);
        end
        if (writes(op)) begin
          old = h_latest[base+sl_dst[s]];
          sl_vd[s] = mv_new(cx);
          h_latest[base+sl_dst[s]] = sl_vd[s];
          mv_drop(old);
        end else if (op == OP_FREE) begin
          old = h_latest[base+sl_dst[s]];
          h_latest[base+sl_dst[s]] = NONE;
          mv_drop(old);
        end
      end
    end
  endtask

  // RETIRE AT THE PULSE
  task model_retire(input integer s, input integer commit);
    integer h, old;
    begin
      h = sl_cx[s] * 256 + sl_dst[s];
      mv_drop(sl_v0[s]);
      mv_drop(sl_v1[s]);
      if (sl_op[s] == OP_FREE) begin
        if (commit) begin
          old = h_committed[h];
          h_committed[h] = NONE;
          mv_drop(old);
        end
      end else if (sl_vd[s] != NONE) begin
        if (commit) begin
          old = h_committed[h];
          h_committed[h] = sl_vd[s];
          mv_state[sl_vd[s]] = V_COMMITTED;
          mv_drop(old);
        end else begin
          mv_state[sl_vd[s]] = V_DISCARDED;
          mv_drop(sl_vd[s]);
        end
      end
      sl_v0[s] = NONE;
      sl_v1[s] = NONE;
    end
  endtask

  // A released or killed context loses both words of every handle.
  task model_unmap_all(input integer cx);
    integer h, a, b;
    begin
      for (h = 0; h < lim_handles; h = h + 1) begin
        a = h_latest[cx*256+h];
        b = h_committed[cx*256+h];
        h_latest[cx*256+h] = NONE;
        h_committed[cx*256+h] = NONE;
        mv_drop(a);
        mv_drop(b);
      end
    end
  endtask

  // PORT MONITOR AND QUEUE DRIVERS
  // Retires are applied to the model before a bind taken at the same edge. The two orders give the
  // same counts here, because every source bind reads a version that its handle still maps.
  always @(posedge clk) begin
    if (rst_n) begin
      if (ret_valid) begin
        if (!sl_busy[ret_tag] || !sl_bound[ret_tag] || sl_retired[ret_tag] || sl_err[ret_tag])
          fail("testbench retired a slot that holds no binding");
        if (trace)
          $display("T %0d retire slot %0d commit %0d op %0h v0 %0d v1 %0d vd %0d", cycle, ret_tag, ret_commit,
                   sl_op[ret_tag], sl_v0[ret_tag], sl_v1[ret_tag], sl_vd[ret_tag]);
        model_retire(ret_tag, ret_commit);
        sl_retired[ret_tag] = 1;
        sl_ret_at[ret_tag] = cycle;
        rq_head = (rq_head + 1) % QDEPTH;
      end
      if (bind_valid && bind_ready) begin
        model_bind(bind_tag, bind_uop);
        if (trace)
          $display("T %0d bind slot %0d op %0h dst %0d s0 %0d s1 %0d, v0 %0d v1 %0d vd %0d err %0d", cycle, bind_tag,
                   sl_op[bind_tag], sl_dst[bind_tag], sl_src0[bind_tag], sl_src1[bind_tag], sl_v0[bind_tag],
                   sl_v1[bind_tag], sl_vd[bind_tag], sl_err[bind_tag]);
        sl_take_at[bind_tag] = cycle;
        bq_head = (bq_head + 1) % QDEPTH;
      end
      if (bound_valid) begin
        if (!sl_busy[bound_tag] || sl_bound[bound_tag] || (sl_take_at[bound_tag] == NONE)) begin
          fail("bind result for a slot with no bind in flight");
        end else begin
          if (bind_err !== (sl_err[bound_tag] != 0)) begin
            if (errors < 40)
              $display("ERROR cycle %0d: slot %0d opcode %0h bind_err %0d, model %0d", cycle, bound_tag,
                       sl_op[bound_tag], bind_err, sl_err[bound_tag]);
            errors = errors + 1;
          end
          if (bind_err && (bind_err_code !== `LMF_FAULT_UNMAPPED)) fail("bind_err_code is not FAULT_UNMAPPED");
          sl_bound[bound_tag] = 1;
          sl_bound_at[bound_tag] = cycle;
        end
      end
      if (flt_valid) fail("control fault reported");
      if (fatal) fail("fatal raised");

      // No page may return while a version of the model holds it. Releases lag the model, so the
      // count can only be lower than the model's.
      if (free_pages > PAGES - live_pages) begin
        if (errors < 40)
          $display("ERROR cycle %0d: %0d pages free, the model holds %0d", cycle, free_pages, live_pages);
        errors = errors + 1;
      end

      // next port values, each queue head no earlier than its edge
      if ((bq_head != bq_tail) && (bq_due[bq_head] <= cycle + 1)) begin
        bind_valid <= 1'b1;
        bind_tag <= bq_tag[bq_head];
        bind_uop <= bq_uop[bq_head];
      end else begin
        bind_valid <= 1'b0;
      end
      if ((rq_head != rq_tail) && (rq_due[rq_head] <= cycle + 1)) begin
        ret_valid <= 1'b1;
        ret_tag <= rq_tag[rq_head];
        ret_commit <= rq_commit[rq_head];
      end else begin
        ret_valid <= 1'b0;
      end
    end
  end

  // SCOREBOARD TASKS
  // a slot with no binding left
  function integer slot_open(input integer tag);
    slot_open = !sl_busy[tag] || sl_retired[tag] || (sl_bound[tag] && sl_err[tag]);
  endfunction

  task automatic take_tag(output integer tag);
    integer tries;
    begin
      tries = 0;
      while (!slot_open(next_tag) && (tries < SLOTS)) begin
        next_tag = (next_tag + 1) % SLOTS;
        tries = tries + 1;
      end
      tag = next_tag;
      next_tag = (next_tag + 1) % SLOTS;
      if (!slot_open(tag)) fail("testbench found no free slot");
      sl_busy[tag] = 1;
      sl_bound[tag] = 0;
      sl_retired[tag] = 0;
      sl_err[tag] = 0;
      sl_take_at[tag] = NONE;
      sl_bound_at[tag] = NONE;
      sl_ret_at[tag] = NONE;
      sl_v0[tag] = NONE;
      sl_v1[tag] = NONE;
      sl_vd[tag] = NONE;
    end
  endtask

  task automatic bind_at(input integer tag, input [`LMF_UOP_W-1:0] uop, input integer due);
    begin
      bq_tag[bq_tail] = tag;
      bq_uop[bq_tail] = uop;
      bq_due[bq_tail] = due;
      bq_tail = (bq_tail + 1) % QDEPTH;
    end
  endtask

  task automatic ret_at(input integer tag, input integer commit, input integer due);
    begin
      rq_tag[rq_tail] = tag;
      rq_commit[rq_tail] = commit;
      rq_due[rq_tail] = due;
      rq_tail = (rq_tail + 1) % QDEPTH;
    end
  endtask

  task automatic wait_bound(input integer tag);
    integer waited;
    begin
      waited = 0;
      while (!sl_bound[tag] && (waited < 2000)) begin
        @(posedge clk);
        waited = waited + 1;
      end
      if (!sl_bound[tag]) fail("bind result never came");
    end
  endtask

  task automatic wait_retired(input integer tag);
    integer waited;
    begin
      waited = 0;
      while (!sl_retired[tag] && (waited < 2000)) begin
        @(posedge clk);
        waited = waited + 1;
      end
      if (!sl_retired[tag]) fail("retire pulse never sent");
    end
  endtask

  task automatic bind_op(input integer cx, input integer op, input integer dst, input integer s0, output integer tag);
    begin
      take_tag(tag);
      bind_at(tag, make_uop(cx, op, dst, s0, 0), 0);
      wait_bound(tag);
    end
  endtask

  task automatic retire_op(input integer tag, input integer commit);
    begin
      ret_at(tag, commit, 0);
      wait_retired(tag);
    end
  endtask

  // reservation of one limb, asked again while a refusal is not final
  task automatic reserve(input integer tag, output integer fit);
    integer tries, peak;
    begin
      fit = 0;
      tries = 0;
      peak = (sl_cx[tag] == CTX_A) ? PEAK_A : PEAK_B;
      while (!fit && (tries < 40)) begin
        rsv_req_valid <= 1'b1;
        rsv_req_tag <= tag;
        @(posedge clk);
        while (!rsv_req_ready) @(posedge clk);
        rsv_req_valid <= 1'b0;
        while (!rsv_rsp_valid) @(posedge clk);
        fit = rsv_rsp_fit;
        if (fit && (used_pages(sl_cx[tag]) + LIMB_PAGES > peak)) fail("writer fits beyond its context's peak");
        if (!fit && rsv_rsp_final && (used_pages(sl_cx[tag]) + LIMB_PAGES <= peak))
          fail("settled refusal while the model fits");
        if (!fit) repeat (20) @(posedge clk);
        tries = tries + 1;
      end
    end
  endtask

  // one translation of a whole limb, checked against the model
  integer xlt_port = 0;
  task automatic translate(input integer tag, input integer opnd);
    integer port, v, e, pg, waited;
    reg [8*`LMF_PAGE_W-1:0] pages;
    begin
      port = xlt_port;
      xlt_port = (xlt_port + 1) % PORTS;
      xlt_req_valid[port] <= 1'b1;
      xlt_req_tag[port*`LMF_TAG_W+:`LMF_TAG_W] <= tag;
      xlt_req_opnd[port*`LMF_OPND_W+:`LMF_OPND_W] <= opnd;
      xlt_req_limb[port*`LMF_CNT_W+:`LMF_CNT_W] <= 0;
      xlt_req_block[port*`LMF_BLOCK_IDX_W+:`LMF_BLOCK_IDX_W] <= 0;
      @(posedge clk);
      while (!xlt_req_ready[port]) @(posedge clk);
      xlt_req_valid[port] <= 1'b0;
      waited = 0;
      while (!xlt_rsp_valid[port] && (waited < 200)) begin
        @(posedge clk);
        waited = waited + 1;
      end
      pages = xlt_rsp_pages[port*8*`LMF_PAGE_W+:8*`LMF_PAGE_W];
      if (trace)
        $display("T %0d translate slot %0d opnd %0d err %0d page %0d", cycle, tag, opnd, xlt_rsp_err[port],
                 pages[`LMF_PAGE_W-1:0]);
      v = (opnd == OPND_DST) ? sl_vd[tag] : (opnd == OPND_SRC1) ? sl_v1[tag] : sl_v0[tag];
      if (!xlt_rsp_valid[port]) begin
        fail("translation never answered");
      end else if (xlt_rsp_err[port]) begin
        $display("ERROR cycle %0d: translation of slot %0d operand %0d failed (opcode %0h, model version %0d)",
                 cycle, tag, opnd, sl_op[tag], v);
        errors = errors + 1;
      end else if (mv_alloc[v]) begin
        for (e = 0; e < LIMB_PAGES; e = e + 1) begin
          if (pages[e*`LMF_PAGE_W+:`LMF_PAGE_W] != mv_page[v*LIMB_PAGES+e]) fail("translation returned other pages");
        end
      end else if (opnd == OPND_DST) begin
        for (e = 0; e < LIMB_PAGES; e = e + 1) begin
          pg = pages[e*`LMF_PAGE_W+:`LMF_PAGE_W];
          if (pg >= PAGES) fail("page number out of range");
          else if (page_owner[pg] != NONE) fail("page handed out while a live version holds it");
          else page_owner[pg] = v;
          mv_page[v*LIMB_PAGES+e] = pg;
        end
        mv_alloc[v] = 1;
        live_pages = live_pages + LIMB_PAGES;
      end else begin
        fail("source translated before its writer allocated it");
      end
      for (e = LIMB_PAGES; e < 8; e = e + 1)
        if (pages[e*`LMF_PAGE_W+:`LMF_PAGE_W] != 0) fail("unused page entry not zero");
    end
  endtask

  task automatic writer_pages(input integer tag);
    integer fit;
    begin
      reserve(tag, fit);
      if (!fit) fail("writer never fitted");
      else translate(tag, OPND_DST);
    end
  endtask

  task automatic own_check(input integer page);
    integer v, waited;
    begin
      own_req_valid <= 1'b1;
      own_req_page <= page;
      @(posedge clk);
      own_req_valid <= 1'b0;
      waited = 0;
      @(posedge clk);
      while (!own_rsp_valid && (waited < 3)) begin
        @(posedge clk);
        waited = waited + 1;
      end
      v = page_owner[page];
      if (!own_rsp_valid) fail("owner answer missing");
      else if (own_rsp_owned !== (v != NONE)) begin
        $display("ERROR cycle %0d: page %0d owned %0d, model version %0d", cycle, page, own_rsp_owned, v);
        errors = errors + 1;
      end else if ((v != NONE) && (own_rsp_ctx !== mv_ctx[v])) fail("owner context differs from the model");
      else if ((v != NONE) && (own_rsp_committed !== (mv_state[v] == V_COMMITTED)))
        fail("committed bit differs from the model");
    end
  endtask

  // the pages of one model version, whatever it holds now
  task automatic own_version(input integer v);
    integer e;
    begin
      if ((v != NONE) && mv_alloc[v]) for (e = 0; e < LIMB_PAGES; e = e + 1) own_check(mv_page[v*LIMB_PAGES+e]);
    end
  endtask

  // Releases lag the model by the control pipeline and the release engine, so the free count is
  // compared once nothing is in flight.
  task automatic settle(input integer scan);
    integer waited, p;
    begin
      waited = 0;
      while ((free_pages != PAGES - live_pages) && (waited < 400)) begin
        @(posedge clk);
        waited = waited + 1;
      end
      repeat (8) @(posedge clk);
      if (free_pages != PAGES - live_pages) begin
        $display("ERROR cycle %0d: %0d pages free, the model holds %0d", cycle, free_pages, live_pages);
        errors = errors + 1;
      end
      if (scan) for (p = 0; p < lim_pages; p = p + 1) own_check(p);
    end
  endtask

  task automatic admit(input integer ctx, input integer pages);
    begin
      adm_req_valid <= 1'b1;
      adm_req_ctx <= ctx;
      adm_req_pages <= pages;
      @(posedge clk);
      while (!adm_req_ready) @(posedge clk);
      adm_req_valid <= 1'b0;
      @(posedge clk);
    end
  endtask

  // a committed version of handle h, with its pages
  task automatic load_commit(input integer cx, input integer h, output integer v);
    integer tag;
    begin
      bind_op(cx, OP_LOAD, h, 0, tag);
      writer_pages(tag);
      v = sl_vd[tag];
      retire_op(tag, 1);
    end
  endtask

  task automatic free_handle(input integer cx, input integer h);
    integer tag;
    begin
      bind_op(cx, OP_FREE, h, 0, tag);
      retire_op(tag, 1);
    end
  endtask

  // MEETING OF A BIND AND A RETIRE
  // The bind is placed at edge base and the retire pulse at edge base + offset. The ports do not show
  // when a step enters its lane, so the entry cycles are taken from the documented timing: a bind
  // step enters the bind lane 4 cycles before its bound_valid (unit boundaries note), and the retire
  // stepper loads a retire in the cycle after its pulse and sends its first step then (control
  // pipeline model), when the release lane holds no deferred drop or sweep step ahead of it.
  integer meet_offset = 0;  // offset at which the two documented entry cycles coincide
  integer met[0:CASES-1];
  integer meet_log = 1;

  task automatic meet(input integer case_id, input [8*24-1:0] label, output integer btag,
                      input [`LMF_UOP_W-1:0] buop, input integer rtag, input integer rcommit, input integer offset);
    integer base, bind_step, ret_step;
    begin
      take_tag(btag);
      base = cycle + 8;
      bind_at(btag, buop, base);
      ret_at(rtag, rcommit, base + offset);
      wait_bound(btag);
      wait_retired(rtag);
      bind_step = sl_bound_at[btag] - 4;
      ret_step = sl_ret_at[rtag] + 1;
      if (sl_take_at[btag] != base) fail("bind not taken at the planned edge");
      if (sl_ret_at[rtag] != base + offset) fail("retire not sent at the planned edge");
      if (bind_step == ret_step) met[case_id] = met[case_id] + 1;
      if (meet_log)
        $display("%0s %0s offset %0d: bind at %0d, bound at %0d, bind step %0d, retire at %0d, retire step %0d%0s",
                 NAME, label, offset, sl_take_at[btag], sl_bound_at[btag], bind_step, sl_ret_at[rtag], ret_step,
                 (bind_step == ret_step) ? ", same cycle" : "");
    end
  endtask

  // CASES
  integer next_handle = 1;

  task automatic fresh_handle(output integer h);
    begin
      h = next_handle;
      next_handle = (next_handle == 200) ? 1 : next_handle + 1;
    end
  endtask

  // A source bind of v beside the commit of v's writer, whose commit drops the old version v0 to
  // zero. v0 must come back and v must stay.
  task automatic case_commit_beside_source(input integer offset);
    integer h, v0, w, r, v;
    begin
      fresh_handle(h);
      load_commit(CTX_A, h, v0);
      bind_op(CTX_A, OP_LOAD, h, 0, w);
      writer_pages(w);
      v = sl_vd[w];
      repeat (10) @(posedge clk);
      meet(0, "commit, source", r, make_uop(CTX_A, OP_STORE, 0, h, 0), w, 1, offset);
      if (sl_v0[r] != v) fail("source bind did not name the writer's version");
      translate(r, OPND_SRC0);
      settle(0);
      own_version(v0);
      own_version(v);
      retire_op(r, 1);
      free_handle(CTX_A, h);
      settle(0);
      own_version(v);
    end
  endtask

  // A source bind of v beside the discard of v's writer. The latest word still maps v, so the count
  // goes from 2 to 2 and must never pass through zero.
  task automatic case_discard_beside_source(input integer offset);
    integer h, w, r, v;
    begin
      fresh_handle(h);
      bind_op(CTX_A, OP_LOAD, h, 0, w);
      writer_pages(w);
      v = sl_vd[w];
      repeat (10) @(posedge clk);
      meet(1, "discard, source", r, make_uop(CTX_A, OP_STORE, 0, h, 0), w, 0, offset);
      settle(0);
      own_version(v);
      retire_op(r, 1);
      settle(0);
      own_version(v);
      free_handle(CTX_A, h);
      settle(0);
      own_version(v);
    end
  endtask

  // A source bind of v beside the retire of the last older reader of v, with only the latest word
  // mapping v besides the two readers.
  task automatic case_reader_beside_source(input integer offset);
    integer h, w, r1, r2, v;
    begin
      fresh_handle(h);
      bind_op(CTX_A, OP_LOAD, h, 0, w);
      writer_pages(w);
      v = sl_vd[w];
      retire_op(w, 0);
      bind_op(CTX_A, OP_STORE, 0, h, r1);
      repeat (10) @(posedge clk);
      meet(2, "reader, source", r2, make_uop(CTX_A, OP_STORE, 0, h, 0), r1, 1, offset);
      settle(0);
      own_version(v);
      free_handle(CTX_A, h);
      settle(0);
      own_version(v);
      retire_op(r2, 1);
      settle(0);
      own_version(v);
    end
  endtask

  // The same with v committed, and the new reader translating v.
  task automatic case_reader_beside_source_committed(input integer offset);
    integer h, r1, r2, v;
    begin
      fresh_handle(h);
      load_commit(CTX_A, h, v);
      bind_op(CTX_A, OP_STORE, 0, h, r1);
      translate(r1, OPND_SRC0);
      repeat (10) @(posedge clk);
      meet(3, "reader, source, commit", r2, make_uop(CTX_A, OP_STORE, 0, h, 0), r1, 1, offset);
      translate(r2, OPND_SRC0);
      free_handle(CTX_A, h);
      settle(0);
      own_version(v);
      retire_op(r2, 1);
      settle(0);
      own_version(v);
    end
  endtask

  // A destination bind that replaces a committed v beside the retire of a reader of v. v keeps its
  // committed reference until the new writer commits.
  task automatic case_replace_beside_reader(input integer offset);
    integer h, r1, w2, v, v2;
    begin
      fresh_handle(h);
      load_commit(CTX_A, h, v);
      bind_op(CTX_A, OP_STORE, 0, h, r1);
      repeat (10) @(posedge clk);
      meet(4, "replace, reader", w2, make_uop(CTX_A, OP_LOAD, h, 0, 0), r1, 1, offset);
      settle(0);
      own_version(v);
      writer_pages(w2);
      v2 = sl_vd[w2];
      retire_op(w2, 1);
      settle(0);
      own_version(v);
      own_version(v2);
      free_handle(CTX_A, h);
      settle(0);
      own_version(v2);
    end
  endtask

  // The same with v mapped by the latest word alone, so the deferred drop or the reader's retire,
  // whichever lands last, releases v.
  task automatic case_replace_beside_last_reader(input integer offset);
    integer h, w, r1, w2, v;
    begin
      fresh_handle(h);
      bind_op(CTX_A, OP_LOAD, h, 0, w);
      writer_pages(w);
      v = sl_vd[w];
      retire_op(w, 0);
      bind_op(CTX_A, OP_STORE, 0, h, r1);
      repeat (10) @(posedge clk);
      meet(5, "replace, last reader", w2, make_uop(CTX_A, OP_LOAD, h, 0, 0), r1, 1, offset);
      settle(0);
      own_version(v);
      writer_pages(w2);
      retire_op(w2, 0);
      free_handle(CTX_A, h);
      settle(0);
    end
  endtask

  // A FREE of h beside the commit of h's writer. The commit drops the old version v0 to zero, and v
  // keeps its committed reference until the FREE retires. A source bind after the FREE must find h
  // unmapped.
  task automatic case_free_beside_commit(input integer offset);
    integer h, v0, w, f, r, v;
    begin
      fresh_handle(h);
      load_commit(CTX_A, h, v0);
      bind_op(CTX_A, OP_LOAD, h, 0, w);
      writer_pages(w);
      v = sl_vd[w];
      repeat (10) @(posedge clk);
      meet(6, "free, commit", f, make_uop(CTX_A, OP_FREE, h, 0, 0), w, 1, offset);
      bind_op(CTX_A, OP_STORE, 0, h, r);
      if (!sl_err[r]) fail("source bind after a FREE found the handle mapped");
      settle(0);
      own_version(v0);
      own_version(v);
      retire_op(f, 1);
      settle(0);
      own_version(v);
    end
  endtask

  // A FREE of h beside the discard of h's writer, which drops v's last two references in one
  // cycle from the two lanes. The committed v0 stays until the FREE retires.
  task automatic case_free_beside_discard(input integer offset);
    integer h, v0, w, f, v;
    begin
      fresh_handle(h);
      load_commit(CTX_A, h, v0);
      bind_op(CTX_A, OP_LOAD, h, 0, w);
      writer_pages(w);
      v = sl_vd[w];
      repeat (10) @(posedge clk);
      meet(7, "free, discard", f, make_uop(CTX_A, OP_FREE, h, 0, 0), w, 0, offset);
      settle(0);
      own_version(v);
      own_version(v0);
      retire_op(f, 1);
      settle(0);
      own_version(v0);
    end
  endtask

  // A source bind of v and, in the next cycle, a destination bind that replaces v, with v mapped by
  // the latest word and one older reader alone. The older reader retires beside the source bind.
  // The increment must land before the deferred drop of the latest word, and v must stay until
  // the new reader retires.
  task automatic case_source_then_replace(input integer offset);
    integer h, w, r1, r2, w2, v, base, bind_step, ret_step;
    begin
      fresh_handle(h);
      bind_op(CTX_A, OP_LOAD, h, 0, w);
      writer_pages(w);
      v = sl_vd[w];
      retire_op(w, 0);
      bind_op(CTX_A, OP_STORE, 0, h, r1);
      repeat (10) @(posedge clk);
      take_tag(r2);
      take_tag(w2);
      base = cycle + 8;
      bind_at(r2, make_uop(CTX_A, OP_STORE, 0, h, 0), base);
      bind_at(w2, make_uop(CTX_A, OP_LOAD, h, 0, 0), base + 1);
      ret_at(r1, 1, base + offset);
      wait_bound(r2);
      wait_bound(w2);
      wait_retired(r1);
      bind_step = sl_bound_at[r2] - 4;
      ret_step = sl_ret_at[r1] + 1;
      if ((sl_take_at[r2] != base) || (sl_take_at[w2] != base + 1)) fail("binds not taken back to back");
      if (bind_step == ret_step) met[8] = met[8] + 1;
      if (meet_log)
        $display("%0s source, replace offset %0d: binds at %0d and %0d, bound at %0d and %0d, retire at %0d%0s",
                 NAME, offset, sl_take_at[r2], sl_take_at[w2], sl_bound_at[r2], sl_bound_at[w2], sl_ret_at[r1],
                 (bind_step == ret_step) ? ", same cycle as the source step" : "");
      if (sl_v0[r2] != v) fail("source bind did not name the replaced version");
      settle(0);
      own_version(v);
      retire_op(w2, 0);
      settle(0);
      own_version(v);
      retire_op(r2, 1);
      free_handle(CTX_A, h);
      settle(0);
      own_version(v);
    end
  endtask

  task automatic run_case(input integer id, input integer offset);
    case (id)
      0: case_commit_beside_source(offset);
      1: case_discard_beside_source(offset);
      2: case_reader_beside_source(offset);
      3: case_reader_beside_source_committed(offset);
      4: case_replace_beside_reader(offset);
      5: case_replace_beside_last_reader(offset);
      6: case_free_beside_commit(offset);
      7: case_free_beside_discard(offset);
      default: case_source_then_replace(offset);
    endcase
  endtask

  // WAVES OF ONE HANDLE PAIR
  // Eight micro-operations on two handles of one context are bound back to back while the eight of
  // the wave before retire one per cycle beside them. Writers commit in program order, and one in
  // eight is discarded. A source that is unmapped at its point in program order is turned into a
  // LOAD, because a refused bind faults its context.
  integer wave_binds = 0;
  integer wave_translations = 0;

  task automatic waves(input integer cx, input integer h0, input integer h1, input integer count, input integer peak,
                       input integer ret_offset);
    integer w, k, n, pn, pick, base, op, d, s0, s1, fit, waited, all, t;
    integer tag[0:7];
    integer commit[0:7];
    integer ptag[0:7];
    integer pcommit[0:7];
    integer mapped[0:1];
    begin
      pn = 0;
      for (w = 0; w <= count; w = w + 1) begin
        n = (w == count) ? 0 : 8;
        mapped[0] = (h_latest[cx*256+h0] != NONE);
        mapped[1] = (h_latest[cx*256+h1] != NONE);
        base = cycle + 4;
        for (k = 0; k < n; k = k + 1) begin
          pick = $urandom % 16;
          d = (pick % 2) ? h1 : h0;
          s0 = (pick % 2) ? h0 : h1;
          s1 = d;
          case (pick / 2)
            0, 1: op = OP_LOAD;
            2, 3: op = OP_STORE;
            4: op = OP_COPY;
            5: op = OP_ADD;
            6: op = ((($urandom % 4) == 0)) ? OP_FREE : OP_STORE;
            default: op = OP_NOP;
          endcase
          if (op == OP_STORE) s0 = d;
          if ((reads0(op) && !mapped[(s0 == h0) ? 0 : 1]) || (reads1(op) && !mapped[(s1 == h0) ? 0 : 1])) op = OP_LOAD;
          if (writes(op)) mapped[(d == h0) ? 0 : 1] = 1;
          if (op == OP_FREE) mapped[(d == h0) ? 0 : 1] = 0;
          take_tag(t);
          tag[k] = t;
          bind_at(tag[k], make_uop(cx, op, d, s0, s1), base);
          commit[k] = (($urandom % 8) != 0);
        end
        for (k = 0; k < pn; k = k + 1) ret_at(ptag[k], pcommit[k], base + ret_offset + k);
        waited = 0;
        all = 0;
        while (!all && (waited < 3000)) begin
          @(posedge clk);
          waited = waited + 1;
          all = 1;
          for (k = 0; k < n; k = k + 1) if (!sl_bound[tag[k]]) all = 0;
          for (k = 0; k < pn; k = k + 1) if (!sl_retired[ptag[k]]) all = 0;
        end
        if (!all) fail("wave did not drain");
        wave_binds = wave_binds + n;

        // pages for the writers that fit with room, then sources whose writer committed with pages
        pn = 0;
        for (k = 0; k < n; k = k + 1) begin
          if (sl_err[tag[k]]) begin
            fail("wave bind refused");
          end else begin
            if ((sl_vd[tag[k]] != NONE) && (($urandom % 2) == 0) && (used_pages(cx) + 2 * LIMB_PAGES <= peak)) begin
              reserve(tag[k], fit);
              if (fit) begin
                translate(tag[k], OPND_DST);
                wave_translations = wave_translations + 1;
              end
            end
            if ((sl_v0[tag[k]] != NONE) && (mv_state[sl_v0[tag[k]]] == V_COMMITTED) && mv_alloc[sl_v0[tag[k]]]) begin
              translate(tag[k], OPND_SRC0);
              wave_translations = wave_translations + 1;
            end
            ptag[pn] = tag[k];
            pcommit[pn] = commit[k];
            pn = pn + 1;
          end
        end
      end
    end
  endtask

  // SWEEP OF ONE CONTEXT BESIDE WAVES OF ANOTHER
  integer sweep_binds = 0;

  task automatic fill_context(input integer cx, input integer first, input integer count);
    integer k, v;
    begin
      for (k = 0; k < count; k = k + 1) load_commit(cx, first + k, v);
    end
  endtask

  // LOADs of one handle back to back, each retired with commit as soon as it is bound, while
  // sweep_on is high. Every LOAD replaces the version before it, so the release lane gets a
  // deferred drop and a retire step for each.
  integer sweep_on = 0;
  integer stream_binds = 0;

  task automatic load_stream(input integer cx, input integer h);
    integer issued, retired, t;
    integer ring[0:31];
    begin
      issued = 0;
      retired = 0;
      while (sweep_on || (retired < issued)) begin
        @(posedge clk);
        if (sweep_on && (issued - retired < 16)) begin
          take_tag(t);
          ring[issued%32] = t;
          bind_at(t, make_uop(cx, OP_LOAD, h, 0, 0), 0);
          issued = issued + 1;
        end
        if ((retired < issued) && sl_bound[ring[retired%32]]) begin
          ret_at(ring[retired%32], 1, 0);
          retired = retired + 1;
        end
      end
      stream_binds = stream_binds + issued;
      repeat (10) @(posedge clk);
    end
  endtask

  task automatic release_beside_waves(input integer kill, input integer stream);
    integer w, r, v, start, done_at, binds_before, waited;
    begin
      fill_context(CTX_A, 100, 8);
      if (kill) begin
        bind_op(CTX_A, OP_LOAD, 100, 0, w);
        writer_pages(w);
        bind_op(CTX_A, OP_STORE, 0, 101, r);
      end
      settle(0);
      binds_before = stream ? stream_binds : wave_binds;
      sweep_on = 1;
      fork
        if (stream) load_stream(CTX_B, 22);
        else waves(CTX_B, 20, 21, 24, PEAK_B, 1);
        begin
          repeat (30) @(posedge clk);
          start = cycle;
          if (kill) begin
            kill_valid <= 1'b1;
            kill_ctx <= CTX_A;
            @(posedge clk);
            model_unmap_all(CTX_A);
            repeat (6) @(posedge clk);
            ret_at(w, 0, 0);
            ret_at(r, 0, 0);
            waited = 0;
            while (!kill_ack && (waited < 5000)) begin
              @(posedge clk);
              waited = waited + 1;
            end
            if (!kill_ack) fail("kill never acknowledged");
            kill_valid <= 1'b0;
          end else begin
            jrel_valid <= 1'b1;
            jrel_ctx <= CTX_A;
            @(posedge clk);
            while (!jrel_ready) @(posedge clk);
            jrel_valid <= 1'b0;
            model_unmap_all(CTX_A);
            waited = 0;
            while (!jrel_done && (waited < 5000)) begin
              @(posedge clk);
              waited = waited + 1;
            end
            if (!jrel_done) fail("job release never done");
          end
          done_at = cycle;
          sweep_on = 0;
          sweep_binds = (stream ? stream_binds : wave_binds) - binds_before;
          $display("%0s: %0s of context %0d took %0d cycles beside %0s of context %0d", NAME,
                   kill ? "kill" : "job release", CTX_A, done_at - start, stream ? "a LOAD stream" : "waves", CTX_B);
          if (live_of(CTX_A) != 0) fail("context still holds versions in the model");
        end
      join
      settle(1);
      if (used_pages(CTX_A) != 0) fail("released context still owns pages in the model");
      if (stream) $display("%0s: the LOAD stream bound %0d LOADs", NAME, stream_binds - binds_before);
      else $display("%0s: the waves bound %0d micro-operations", NAME, sweep_binds);
      free_handle(CTX_B, 20);
      free_handle(CTX_B, 21);
      free_handle(CTX_B, 22);
      settle(1);
      admit(CTX_A, PEAK_A);
    end
  endtask

  // RUN
  integer offset, c, total_met, calibrate_tag;

  initial begin
    for (i = 0; i < MV; i = i + 1) begin
      mv_live[i] = 0;
      mv_refs[i] = 0;
      mv_alloc[i] = 0;
      mv_free_stack[i] = MV - 1 - i;
    end
    mv_free_top = MV;
    for (i = 0; i < PAGES; i = i + 1) page_owner[i] = NONE;
    for (i = 0; i < 16 * 256; i = i + 1) begin
      h_latest[i] = NONE;
      h_committed[i] = NONE;
    end
    for (i = 0; i < SLOTS; i = i + 1) begin
      sl_busy[i] = 0;
      sl_bound[i] = 0;
      sl_retired[i] = 0;
      sl_err[i] = 0;
      sl_take_at[i] = NONE;
      sl_v0[i] = NONE;
      sl_v1[i] = NONE;
      sl_vd[i] = NONE;
    end
    for (i = 0; i < CASES; i = i + 1) met[i] = 0;
    i = $urandom(seed);
    if ($test$plusargs("trace")) trace = 1;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    admit(CTX_A, PEAK_A);
    admit(CTX_B, PEAK_B);

    // CALIBRATION
    // One source bind on an idle unit gives the distance from the transfer to bound_valid, and with
    // it the retire offset at which the documented lane entries coincide.
    bind_op(CTX_A, OP_LOAD, 250, 0, calibrate_tag);
    retire_op(calibrate_tag, 0);
    bind_op(CTX_A, OP_STORE, 0, 250, calibrate_tag);
    meet_offset = sl_bound_at[calibrate_tag] - sl_take_at[calibrate_tag] - 5;
    $display("%0s: a one-step bind is bound %0d cycles after its transfer, so the lanes meet at retire offset %0d",
             NAME, sl_bound_at[calibrate_tag] - sl_take_at[calibrate_tag], meet_offset);
    retire_op(calibrate_tag, 1);
    free_handle(CTX_A, 250);
    settle(1);
    // MEETINGS, EACH CASE OVER EVERY OFFSET
    for (c = 0; c < CASES; c = c + 1) begin
      for (offset = meet_offset - SPREAD; offset <= meet_offset + SPREAD; offset = offset + 1) run_case(c, offset);
      settle(1);
    end
    total_met = 0;
    for (c = 0; c < CASES; c = c + 1) begin
      if (met[c] == 0) fail("a case never put its bind step and retire step in one cycle");
      total_met = total_met + met[c];
    end
    $display("%0s: %0d of %0d directed runs put the two steps in one cycle", NAME, total_met, CASES * (2 * SPREAD + 1));

    // BACK TO BACK ON ONE HANDLE PAIR
    meet_log = 0;
    for (offset = 0; offset < 4; offset = offset + 1) begin
      waves(CTX_A, 40, 41, 20, PEAK_A, offset);
      free_handle(CTX_A, 40);
      free_handle(CTX_A, 41);
      settle(1);
    end
    $display("%0s: waves bound %0d micro-operations with %0d translations", NAME, wave_binds, wave_translations);

    // RELEASE AND KILL SWEEPS BESIDE ANOTHER CONTEXT
    release_beside_waves(0, 0);
    release_beside_waves(1, 0);
    release_beside_waves(0, 1);
    release_beside_waves(1, 1);

    repeat (20) @(posedge clk);
    if (live_pages != 0) fail("the model still holds pages at the end");
    if (free_pages != PAGES) fail("pages missing at the end");
    $display("%0s: %0d cycles", NAME, cycle);
    if (errors == 0) $display("PASS %0s", NAME);
    else $display("FAIL %0s: %0d errors", NAME, errors);
    $finish;
  end

endmodule
