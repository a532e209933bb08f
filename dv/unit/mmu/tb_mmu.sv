// Memory manager against a scoreboard model, unit translation traffic and a reference model of versions and pages.
`include "lmf_defs.vh"
`include "lmf_mmu_defs.vh"

module tb_mmu;

  localparam PAGES = 128;
  localparam LANES = 64;
  localparam PAGE_LOG = 8;  // log2 of the words in a page at LANES
  localparam SEED = 7;
  localparam WATCHDOG_CYCLES = 400000;
  localparam RUN_CYCLES = 40000;
  localparam RESET_AT = 22000;
  localparam QUIET_EVERY = 9000;
  localparam NCTX = 4;
  localparam SLOTS = 32;
  localparam PORTS = 6;
  localparam MV = 768;  // model versions
  localparam MAXB = 16;  // blocks per limb kept by the model
  localparam HMAX = 20;  // handles a job writes
  localparam BAD_HANDLE = 40;  // never written
  localparam PROBE_CX = 2;  // context and handle of the fault probe
  localparam PROBE_HANDLE = 33;
  localparam BAD_PARAM = 1;  // expected bind failures
  localparam BAD_UNMAPPED = 2;
  localparam QDEPTH = 512;
  localparam NONE = -1;

  // slot states
  localparam E_FREE = 0;
  localparam E_BINDING = 1;
  localparam E_BOUND = 2;
  localparam E_RSV = 3;  // waiting for a reservation answer
  localparam E_ISSUED = 4;
  localparam E_DONE = 5;  // translations finished, retire pending
  localparam E_DROP = 6;  // dropped by a kill, retire pending
  localparam E_ERRRET = 7;  // bind failed, optional retire pending

  // context states
  localparam C_IDLE = 0;
  localparam C_ADMIT = 1;
  localparam C_RUN = 2;
  localparam C_END = 3;
  localparam C_JREL = 4;
  localparam C_JWAIT = 5;
  localparam C_KILL = 6;

  // model version states
  localparam V_WRITING = 0;
  localparam V_COMMITTED = 1;
  localparam V_DISCARDED = 2;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  integer cycle = 0;
  integer errors = 0;
  integer dummy;
  integer seed = SEED;

  always #5 clk = ~clk;

  // DUT PORTS
  reg bind_valid_r = 0;
  reg [`LMF_TAG_W-1:0] bind_tag_r = 0;
  reg [`LMF_UOP_W-1:0] bind_uop_r = 0;
  reg rsv_req_valid_r = 0;
  reg [`LMF_TAG_W-1:0] rsv_req_tag_r = 0;
  reg ret_valid_r = 0;
  reg [`LMF_TAG_W-1:0] ret_tag_r = 0;
  reg ret_commit_r = 0;
  reg [PORTS-1:0] xlt_req_valid_r = 0;
  reg [PORTS*`LMF_TAG_W-1:0] xlt_req_tag_r = 0;
  reg [PORTS*`LMF_OPND_W-1:0] xlt_req_opnd_r = 0;
  reg [PORTS*`LMF_CNT_W-1:0] xlt_req_limb_r = 0;
  reg [PORTS*`LMF_BLOCK_IDX_W-1:0] xlt_req_block_r = 0;
  reg adm_req_valid_r = 0;
  reg [`LMF_CTX_W-1:0] adm_req_ctx_r = 0;
  reg [11:0] adm_req_pages_r = 0;
  reg jrel_valid_r = 0;
  reg [`LMF_CTX_W-1:0] jrel_ctx_r = 0;
  reg kill_valid_r = 0;
  reg [`LMF_CTX_W-1:0] kill_ctx_r = 0;
  reg own_req_valid_r = 0;
  reg [`LMF_PAGE_W-1:0] own_req_page_r = 0;

  wire bind_ready;
  wire bound_valid;
  wire [`LMF_TAG_W-1:0] bound_tag;
  wire bind_err;
  wire [`LMF_FAULT_W-1:0] bind_err_code;
  wire rsv_req_ready;
  wire rsv_rsp_valid;
  wire rsv_rsp_fit;
  wire rsv_rsp_final;
  wire [PORTS-1:0] xlt_req_ready;
  wire [PORTS-1:0] xlt_rsp_valid;
  wire [PORTS*8*`LMF_PAGE_W-1:0] xlt_rsp_pages;
  wire [PORTS-1:0] xlt_rsp_err;
  wire adm_req_ready;
  wire jrel_ready;
  wire jrel_done;
  wire kill_ack;
  wire own_rsp_valid;
  wire [`LMF_CTX_W-1:0] own_rsp_ctx;
  wire own_rsp_committed;
  wire own_rsp_owned;
  wire flt_valid;
  wire [`LMF_CTX_W-1:0] flt_ctx;
  wire [`LMF_FAULT_W-1:0] flt_code;
  wire [31:0] flt_info;
  wire fatal;
  wire [11:0] free_pages;

  lmf_mmu_top #(
      .PAGES(PAGES),
      .LANES(LANES)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .bind_valid       (bind_valid_r),
      .bind_ready       (bind_ready),
      .bind_tag         (bind_tag_r),
      .bind_uop         (bind_uop_r),
      .bound_valid      (bound_valid),
      .bound_tag        (bound_tag),
      .bind_err         (bind_err),
      .bind_err_code    (bind_err_code),
      .rsv_req_valid    (rsv_req_valid_r),
      .rsv_req_ready    (rsv_req_ready),
      .rsv_req_tag      (rsv_req_tag_r),
      .rsv_rsp_valid    (rsv_rsp_valid),
      .rsv_rsp_fit      (rsv_rsp_fit),
      .rsv_rsp_final    (rsv_rsp_final),
      .ret_valid        (ret_valid_r),
      .ret_tag          (ret_tag_r),
      .ret_commit       (ret_commit_r),
      .xlt_req_valid    (xlt_req_valid_r),
      .xlt_req_ready    (xlt_req_ready),
      .xlt_req_tag      (xlt_req_tag_r),
      .xlt_req_opnd     (xlt_req_opnd_r),
      .xlt_req_limb     (xlt_req_limb_r),
      .xlt_req_block    (xlt_req_block_r),
      .xlt_rsp_valid    (xlt_rsp_valid),
      .xlt_rsp_pages    (xlt_rsp_pages),
      .xlt_rsp_err      (xlt_rsp_err),
      .adm_req_valid    (adm_req_valid_r),
      .adm_req_ready    (adm_req_ready),
      .adm_req_ctx      (adm_req_ctx_r),
      .adm_req_pages    (adm_req_pages_r),
      .jrel_valid       (jrel_valid_r),
      .jrel_ready       (jrel_ready),
      .jrel_ctx         (jrel_ctx_r),
      .jrel_done        (jrel_done),
      .kill_valid       (kill_valid_r),
      .kill_ctx         (kill_ctx_r),
      .kill_ack         (kill_ack),
      .own_req_valid    (own_req_valid_r),
      .own_req_page     (own_req_page_r),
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

  // COVERAGE COUNTERS
  integer n_bind_param = 0;
  integer n_bind = 0, n_bind_err = 0, n_ret = 0, n_discard = 0, n_kill = 0, n_jrel = 0;
  integer n_xlt = 0, n_alloc = 0, n_repeat = 0, n_reissue = 0, n_not_fit = 0, n_fit_after = 0;
  integer n_free_behind = 0, n_quiet = 0, n_quota_kill = 0, n_bad_xlt = 0, n_own = 0;
  integer kill_max = 0, n_final = 0;

  // MODEL: VERSIONS AND PAGES
  integer mv_live[0:MV-1];
  integer mv_ctx[0:MV-1];
  integer mv_logn[0:MV-1];
  integer mv_pidx[0:MV-1];
  integer mv_refs[0:MV-1];
  integer mv_state[0:MV-1];
  integer mv_rec[0:MV-1];  // recorded blocks, one bit each
  integer mv_page[0:MV*MAXB*8-1];
  integer mv_free_stack[0:MV-1];
  integer mv_free_top;
  integer page_owner[0:PAGES-1];

  // MODEL: CONTEXTS AND HANDLES
  integer cx_id[0:NCTX-1];
  integer cx_state[0:NCTX-1];
  integer cx_peak[0:NCTX-1];
  integer cx_logn[0:NCTX-1];
  integer cx_left[0:NCTX-1];
  integer cx_wake[0:NCTX-1];
  integer cx_seq[0:NCTX-1];
  integer cx_kill_req[0:NCTX-1];
  integer h_latest[0:NCTX*256-1];
  integer h_committed[0:NCTX*256-1];

  // MODEL: WINDOW SLOTS
  integer sl_state[0:SLOTS-1];
  integer sl_cx[0:SLOTS-1];
  integer sl_op[0:SLOTS-1];
  integer sl_limbs[0:SLOTS-1];
  integer sl_logn[0:SLOTS-1];
  integer sl_pidx[0:SLOTS-1];
  integer sl_dst[0:SLOTS-1];
  integer sl_src[0:SLOTS*3-1];
  integer sl_cnt[0:SLOTS*5-1];  // limbs per operand
  integer sl_ver[0:SLOTS*40-1];
  integer sl_seq[0:SLOTS-1];
  integer sl_serial[0:SLOTS-1];
  integer sl_need[0:SLOTS-1];
  integer sl_fit[0:SLOTS-1];
  integer sl_not_fit[0:SLOTS-1];
  integer sl_wake[0:SLOTS-1];
  integer sl_pend[0:SLOTS-1];  // translations queued
  integer sl_out[0:SLOTS-1];  // translations sent and not answered
  integer sl_round[0:SLOTS-1];
  integer sl_commit[0:SLOTS-1];
  integer sl_err_ret[0:SLOTS-1];
  integer sl_bind_err[0:SLOTS-1];  // expected result of the bind in flight
  integer serial_next = 1;

  // TRANSLATION QUEUES
  integer q_slot[0:PORTS*QDEPTH-1];
  integer q_opnd[0:PORTS*QDEPTH-1];
  integer q_limb[0:PORTS*QDEPTH-1];
  integer q_block[0:PORTS*QDEPTH-1];
  integer q_serial[0:PORTS*QDEPTH-1];
  integer q_head[0:PORTS-1];
  integer q_tail[0:PORTS-1];
  integer o_slot[0:PORTS*QDEPTH-1];
  integer o_opnd[0:PORTS*QDEPTH-1];
  integer o_limb[0:PORTS*QDEPTH-1];
  integer o_block[0:PORTS*QDEPTH-1];
  integer o_bad[0:PORTS*QDEPTH-1];
  integer o_head[0:PORTS-1];
  integer o_tail[0:PORTS-1];

  // handshake bookkeeping
  integer bind_slot = NONE;  // offered on the bind port
  integer bind_expect_err = 0;
  integer rsv_slot = NONE;
  integer rsv_sent = 0;
  integer adm_cx = NONE;
  integer jrel_cx = NONE;
  integer jrel_sent = 0;
  integer kill_cx = NONE;
  integer kill_start = 0;
  integer own_due = 0;
  integer own_page = 0;
  integer own_checking = 0;
  integer pause = 0;
  integer probing = 0;  // the fault probe at the end drives the bind port
  integer rating = 0;  // the rate cases at the end drive the bind and retire ports
  integer quiet_start = 0;
  integer quiet_page = 0;
  integer next_quiet = QUIET_EVERY;
  integer reset_done = 0;
  integer reset_hold = 0;
  integer ret_rr = 0;
  integer issue_rr = 0;

  integer i, j, k, p;

  // Loop bounds are variables so that Verilator keeps the loops instead of unrolling every call inside them.
  integer lim_slots = SLOTS, lim_ports = PORTS, lim_ctx = NCTX, lim_blocks = MAXB, lim_versions = MV;
  integer lim_pages = PAGES, lim_handles = HMAX, lim_eight = 8, lim_three = 3, lim_five = 5, lim_forty = 40;
  integer lim_handles_all = 256;

  // LIMB SIZES AND SMALL UTILITIES
  function integer pages_per_limb(input integer logn);
    pages_per_limb = 1 << (logn - PAGE_LOG);
  endfunction

  function integer block_pages(input integer logn);
    block_pages = (pages_per_limb(logn) >= 8) ? 8 : pages_per_limb(logn);
  endfunction

  function integer limb_blocks(input integer logn);
    limb_blocks = (pages_per_limb(logn) >= 8) ? pages_per_limb(logn) / 8 : 1;
  endfunction

  function integer rnd(input integer n);
    rnd = $urandom % n;
  endfunction

  task fail(input [8*96-1:0] what);
    begin
      errors = errors + 1;
      if (errors < 20) $display("ERROR cycle %0d: %0s", cycle, what);
    end
  endtask

  function [`LMF_UOP_W-1:0] make_uop(input integer ctx, input integer op, input integer cnt, input integer logn,
                                     input integer dst, input integer s0, input integer s1, input integer s2,
                                     input integer pidx, input integer imm);
    reg [`LMF_UOP_W-1:0] u;
    begin
      u = 0;
      u[`LMF_UOP_CTX_LSB+:`LMF_CTX_W] = ctx;
      u[`LMF_UOP_OP_LSB+:`LMF_OP_W] = op;
      u[`LMF_UOP_CNT_LSB+:`LMF_CNT_W] = cnt;
      u[`LMF_UOP_LOGN_LSB+:`LMF_LOGN_W] = logn;
      u[`LMF_UOP_DST_LSB+:`LMF_HANDLE_W] = dst;
      u[`LMF_UOP_SRC0_LSB+:`LMF_HANDLE_W] = s0;
      u[`LMF_UOP_SRC1_LSB+:`LMF_HANDLE_W] = s1;
      u[`LMF_UOP_SRC2_LSB+:`LMF_HANDLE_W] = s2;
      u[`LMF_UOP_PIDX_LSB+:`LMF_PRIME_IDX_W] = pidx;
      u[`LMF_UOP_IMM_LSB+:32] = imm;
      u[`LMF_UOP_Q_LSB+:32] = 32'h7fff_c001;
      make_uop = u;
    end
  endfunction

  // MODEL VERSION BOOKKEEPING
  function integer mv_new(input integer cx, input integer logn, input integer pidx, input integer refs);
    integer v;
    begin
      v = mv_free_stack[mv_free_top - 1];
      mv_free_top = mv_free_top - 1;
      mv_live[v] = 1;
      mv_ctx[v] = cx;
      mv_logn[v] = logn;
      mv_pidx[v] = pidx;
      mv_refs[v] = refs;
      mv_state[v] = V_WRITING;
      mv_rec[v] = 0;
      mv_new = v;
    end
  endfunction

  task mv_drop(input integer v);
    integer b, e, pg;
    begin
      if (v != NONE) begin
        if (!mv_live[v] || (mv_refs[v] <= 0)) fail("model reference underflow");
        mv_refs[v] = mv_refs[v] - 1;
        if (mv_refs[v] == 0) begin
          for (b = 0; b < lim_blocks; b = b + 1) begin
            if (mv_rec[v] & (1 << b)) begin
              for (e = 0; e < block_pages(mv_logn[v]); e = e + 1) begin
                pg = mv_page[(v * MAXB + b) * 8 + e];
                page_owner[pg] = NONE;
              end
            end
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

  function integer live_of(input integer cx);
    integer v, n;
    begin
      n = 0;
      for (v = 0; v < lim_versions; v = v + 1) if (mv_live[v] && (mv_ctx[v] == cx)) n = n + 1;
      live_of = n;
    end
  endfunction

  function integer owned_pages(input integer dummy_arg);
    integer pg, n;
    begin
      n = 0;
      for (pg = 0; pg < lim_pages; pg = pg + 1) if (page_owner[pg] != NONE) n = n + 1;
      owned_pages = n;
    end
  endfunction

  // pages of the context's live versions plus unallocated charges of its issued writers
  function integer model_used(input integer cx);
    integer v, s, n, o, l, b, alloc;
    begin
      n = 0;
      for (v = 0; v < lim_versions; v = v + 1) begin
        if (mv_live[v] && (mv_ctx[v] == cx)) begin
          for (b = 0; b < lim_blocks; b = b + 1) if (mv_rec[v] & (1 << b)) n = n + block_pages(mv_logn[v]);
        end
      end
      for (s = 0; s < lim_slots; s = s + 1) begin
        if ((sl_state[s] != E_FREE) && (sl_cx[s] == cx) && sl_fit[s]) begin
          alloc = 0;
          for (o = 3; o < lim_five; o = o + 1) begin
            for (l = 0; l < sl_cnt[s*5+o]; l = l + 1) begin
              v = sl_ver[s*40+o*8+l];
              if (v != NONE) begin
                for (b = 0; b < lim_blocks; b = b + 1) if (mv_rec[v] & (1 << b)) alloc = alloc + block_pages(mv_logn[v]);
              end
            end
          end
          n = n + sl_need[s] - alloc;
        end
      end
      model_used = n;
    end
  endfunction

  // pages mapped in program order, which is what a job declares its peak from
  function integer program_pages(input integer cx);
    integer h, v, n;
    begin
      n = 0;
      for (h = 0; h < lim_handles; h = h + 1) begin
        v = h_latest[cx*256+h];
        if (v != NONE) n = n + pages_per_limb(mv_logn[v]);
      end
      program_pages = n;
    end
  endfunction

  // OPERAND SHAPES (same table as the unit boundaries note)
  localparam OP_NOP = 8'h00, OP_FREE = 8'h02, OP_ADD = 8'h10, OP_MUL = 8'h13, OP_MAC = 8'h15,
      OP_BCONV = 8'h16, OP_COPY = 8'h17, OP_NTT = 8'h20, OP_DECOMP = 8'h40, OP_LOAD = 8'h50, OP_STORE = 8'h51;

  function integer shape_count(input integer op, input integer limbs, input integer opnd);
    begin
      shape_count = 0;
      case (op)
        OP_ADD, OP_MUL: shape_count = ((opnd == 0) || (opnd == 1) || (opnd == 3)) ? limbs : 0;
        OP_MAC: shape_count = (opnd <= 3) ? limbs : 0;
        OP_BCONV: shape_count = ((opnd == 0) || (opnd == 2) || (opnd == 3)) ? 1 : 0;
        OP_COPY: shape_count = ((opnd == 0) || (opnd == 3)) ? limbs : 0;
        OP_NTT: shape_count = ((opnd == 0) || (opnd == 3) || (opnd == 4)) ? limbs : 0;
        OP_DECOMP: shape_count = (opnd == 0) ? 1 : (opnd == 3) ? limbs : 0;
        OP_LOAD, OP_FREE: shape_count = (opnd == 3) ? limbs : 0;
        OP_STORE: shape_count = (opnd == 0) ? limbs : 0;
        default: shape_count = 0;
      endcase
    end
  endfunction

  task shape(input integer op, input integer limbs, output integer c0, output integer c1, output integer c2,
             output integer cd, output integer cs);
    begin
      c0 = shape_count(op, limbs, 0);
      c1 = shape_count(op, limbs, 1);
      c2 = shape_count(op, limbs, 2);
      cd = shape_count(op, limbs, 3);
      cs = shape_count(op, limbs, 4);
    end
  endtask

  // a source run whose handles are mapped with this degree and prime, or NONE
  function integer find_run(input integer cx, input integer len, input integer logn, input integer pidx);
    integer b, l, ok, found, pick, v;
    begin
      found = 0;
      find_run = NONE;
      pick = rnd(HMAX);
      for (b = 0; b <= HMAX - len; b = b + 1) begin
        ok = 1;
        for (l = 0; l < len; l = l + 1) begin
          v = h_latest[cx*256+b+l];
          if ((v == NONE) || (mv_logn[v] != logn) || (mv_pidx[v] != pidx)) ok = 0;
        end
        if (ok) begin
          if ((find_run == NONE) || (b <= pick)) find_run = b;
        end
      end
    end
  endfunction

  // true when a bind of this shape would be refused
  // 0 binds, BAD_PARAM for a degree or prime mismatch, BAD_UNMAPPED when any source limb has no
  // version, which outranks a mismatch.
  function integer bind_bad(input integer cx, input integer op, input integer limbs, input integer logn,
                            input integer s0, input integer s1, input integer s2, input integer imm,
                            input integer pidx);
    integer c0, c1, c2, l, v, bad;
    begin
      c0 = shape_count(op, limbs, 0);
      c1 = shape_count(op, limbs, 1);
      c2 = shape_count(op, limbs, 2);
      bad = 0;
      for (l = 0; l < c0; l = l + 1) begin
        v = h_latest[cx*256+((s0+l)&255)];
        if (v == NONE) bad = BAD_UNMAPPED;
        else if (((mv_logn[v] != logn) || (mv_pidx[v] != ((op == OP_BCONV) ? imm : pidx))) && (bad == 0))
          bad = BAD_PARAM;
      end
      for (l = 0; l < c1; l = l + 1) begin
        v = h_latest[cx*256+((s1+l)&255)];
        if (v == NONE) bad = BAD_UNMAPPED;
        else if (((mv_logn[v] != logn) || (mv_pidx[v] != pidx)) && (bad == 0)) bad = BAD_PARAM;
      end
      for (l = 0; l < c2; l = l + 1) begin
        v = h_latest[cx*256+((s2+l)&255)];
        if (v == NONE) bad = BAD_UNMAPPED;
        else if (((mv_logn[v] != logn) || (mv_pidx[v] != pidx)) && (bad == 0)) bad = BAD_PARAM;
      end
      bind_bad = bad;
    end
  endfunction

  // BIND, AS THE SCOREBOARD DOES IT AT DISPATCH
  task model_bind(input integer s);
    integer cx, c0, c1, c2, cd, cs, l, h, v, o, old, base;
    begin
      cx = sl_cx[s];
      shape(sl_op[s], sl_limbs[s], c0, c1, c2, cd, cs);
      sl_cnt[s*5+0] = c0;
      sl_cnt[s*5+1] = c1;
      sl_cnt[s*5+2] = c2;
      sl_cnt[s*5+3] = (sl_op[s] == OP_FREE) ? 0 : cd;
      sl_cnt[s*5+4] = cs;
      for (o = 0; o < lim_forty; o = o + 1) sl_ver[s*40+o] = NONE;
      for (o = 0; o < lim_three; o = o + 1) begin
        base = sl_src[s*3+o];
        for (l = 0; l < sl_cnt[s*5+o]; l = l + 1) begin
          v = h_latest[cx*256+((base+l)&255)];
          sl_ver[s*40+o*8+l] = v;
          mv_hold(v);
        end
      end
      for (l = 0; l < cd; l = l + 1) begin
        h = cx * 256 + ((sl_dst[s] + l) & 255);
        old = h_latest[h];
        if (sl_op[s] == OP_FREE) begin
          h_latest[h] = NONE;
        end else begin
          v = mv_new(cx, sl_logn[s], sl_pidx[s], 2);
          sl_ver[s*40+3*8+l] = v;
          h_latest[h] = v;
        end
        mv_drop(old);
      end
      for (l = 0; l < cs; l = l + 1) begin
        sl_ver[s*40+4*8+l] = mv_new(cx, sl_logn[s], 0, 1);
      end
      sl_need[s] = (sl_cnt[s*5+3] + cs) * pages_per_limb(sl_logn[s]);
    end
  endtask

  // RETIRE
  task model_retire(input integer s, input integer commit);
    integer cx, l, o, v, h, old;
    begin
      cx = sl_cx[s];
      for (o = 0; o < lim_three; o = o + 1) begin
        for (l = 0; l < sl_cnt[s*5+o]; l = l + 1) mv_drop(sl_ver[s*40+o*8+l]);
      end
      if (sl_op[s] == OP_FREE) begin
        if (commit) begin
          for (l = 0; l < sl_limbs[s]; l = l + 1) begin
            h = cx * 256 + ((sl_dst[s] + l) & 255);
            old = h_committed[h];
            h_committed[h] = NONE;
            if ((old != NONE) && (mv_refs[old] > 1)) n_free_behind = n_free_behind + 1;
            mv_drop(old);
          end
        end
      end else begin
        for (l = 0; l < sl_cnt[s*5+3]; l = l + 1) begin
          v = sl_ver[s*40+3*8+l];
          h = cx * 256 + ((sl_dst[s] + l) & 255);
          if (commit) begin
            old = h_committed[h];
            h_committed[h] = v;
            mv_state[v] = V_COMMITTED;
            mv_drop(old);
          end else begin
            mv_state[v] = V_DISCARDED;
            mv_drop(v);
          end
        end
      end
      for (l = 0; l < sl_cnt[s*5+4]; l = l + 1) mv_drop(sl_ver[s*40+4*8+l]);
      for (o = 0; o < lim_five; o = o + 1) sl_cnt[s*5+o] = 0;
      sl_state[s] = E_FREE;
    end
  endtask

  task model_unmap_all(input integer cx);
    integer h, a, b;
    begin
      for (h = 0; h < lim_handles_all; h = h + 1) begin
        a = h_latest[cx*256+h];
        b = h_committed[cx*256+h];
        h_latest[cx*256+h] = NONE;
        h_committed[cx*256+h] = NONE;
        mv_drop(a);
        mv_drop(b);
      end
    end
  endtask

  // TRANSLATION QUEUES
  task enqueue(input integer s, input integer o, input integer l, input integer b);
    integer port;
    begin
      port = rnd(PORTS);
      q_slot[port*QDEPTH+q_tail[port]] = s;
      q_opnd[port*QDEPTH+q_tail[port]] = o;
      q_limb[port*QDEPTH+q_tail[port]] = l;
      q_block[port*QDEPTH+q_tail[port]] = b;
      q_serial[port*QDEPTH+q_tail[port]] = sl_serial[s];
      q_tail[port] = (q_tail[port] + 1) % QDEPTH;
      sl_pend[s] = sl_pend[s] + 1;
    end
  endtask

  // every block of every operand, destinations in a shuffled order and some of them twice
  task plan_translations(input integer s, input integer writers_only);
    integer o, l, b, nb, n, pick, t;
    integer list_o[0:127];
    integer list_l[0:127];
    integer list_b[0:127];
    begin
      nb = limb_blocks(sl_logn[s]);
      n = 0;
      for (o = 0; o < lim_five; o = o + 1) begin
        if (!writers_only || (o >= 3)) begin
          for (l = 0; l < sl_cnt[s*5+o]; l = l + 1) begin
            for (b = 0; b < nb; b = b + 1) begin
              list_o[n] = o;
              list_l[n] = l;
              list_b[n] = b;
              n = n + 1;
              if ((o >= 3) && (rnd(5) == 0) && (n < 127)) begin
                list_o[n] = o;
                list_l[n] = l;
                list_b[n] = b;
                n = n + 1;
                n_repeat = n_repeat + 1;
              end
            end
          end
        end
      end
      for (t = n - 1; t > 0; t = t - 1) begin
        pick = rnd(t + 1);
        o = list_o[t];
        list_o[t] = list_o[pick];
        list_o[pick] = o;
        o = list_l[t];
        list_l[t] = list_l[pick];
        list_l[pick] = o;
        o = list_b[t];
        list_b[t] = list_b[pick];
        list_b[pick] = o;
      end
      for (t = 0; t < n; t = t + 1) enqueue(s, list_o[t], list_l[t], list_b[t]);
      // a request outside the entry's operands must fail without allocating
      if (rnd(16) == 0) begin
        enqueue(s, 3, 7, 0);
        n_bad_xlt = n_bad_xlt + 1;
      end
    end
  endtask

  // CHECK ONE TRANSLATION ANSWER
  task check_answer(input integer port, input integer s, input integer o, input integer l, input integer b,
                    input integer err, input [8*`LMF_PAGE_W-1:0] pages);
    integer v, e, pg, k_pages, bad;
    begin
      n_xlt = n_xlt + 1;
      bad = (o > 4) || (l >= sl_cnt[s*5+o]);
      if (bad) begin
        if (!err) fail("translation outside the operands was answered");
      end else begin
        v = sl_ver[s*40+o*8+l];
        k_pages = block_pages(sl_logn[s]);
        if (err) begin
          fail("translation failed");
        end else if (mv_rec[v] & (1 << b)) begin
          for (e = 0; e < lim_eight; e = e + 1) begin
            pg = pages[e*`LMF_PAGE_W+:`LMF_PAGE_W];
            if ((e < k_pages) && (pg != mv_page[(v*MAXB+b)*8+e])) fail("translation returned other pages");
            if ((e >= k_pages) && (pg != 0)) fail("unused page entry not zero");
          end
        end else if (o >= 3) begin
          n_alloc = n_alloc + 1;
          for (e = 0; e < lim_eight; e = e + 1) begin
            pg = pages[e*`LMF_PAGE_W+:`LMF_PAGE_W];
            if (e < k_pages) begin
              if (pg >= PAGES) fail("page number out of range");
              else if (page_owner[pg] != NONE) begin
                fail("page handed out while a live version holds it");
              end
              else page_owner[pg] = v;
              mv_page[(v*MAXB+b)*8+e] = pg;
            end else if (pg != 0) begin
              fail("unused page entry not zero");
            end
          end
          mv_rec[v] = mv_rec[v] | (1 << b);
        end else begin
          fail("source block was never written");
        end
      end
    end
  endtask

  // RESET OF THE MODEL
  task model_reset;
    begin
      for (i = 0; i < lim_versions; i = i + 1) begin
        mv_live[i] = 0;
        mv_refs[i] = 0;
        mv_rec[i] = 0;
        mv_free_stack[i] = MV - 1 - i;
      end
      mv_free_top = MV;
      for (i = 0; i < lim_pages; i = i + 1) page_owner[i] = NONE;
      for (i = 0; i < lim_ctx * 256; i = i + 1) begin
        h_latest[i] = NONE;
        h_committed[i] = NONE;
      end
      for (i = 0; i < lim_ctx; i = i + 1) begin
        cx_state[i] = C_IDLE;
        cx_peak[i] = 0;
        cx_wake[i] = cycle + rnd(200);
        cx_kill_req[i] = 0;
      end
      for (i = 0; i < lim_slots; i = i + 1) begin
        sl_state[i] = E_FREE;
        sl_pend[i] = 0;
        sl_out[i] = 0;
        sl_serial[i] = 0;
        sl_bind_err[i] = NONE;
        for (j = 0; j < lim_five; j = j + 1) sl_cnt[i*5+j] = 0;
      end
      for (i = 0; i < lim_ports; i = i + 1) begin
        q_head[i] = 0;
        q_tail[i] = 0;
        o_head[i] = 0;
        o_tail[i] = 0;
      end
      bind_slot = NONE;
      rsv_slot = NONE;
      rsv_sent = 0;
      adm_cx = NONE;
      jrel_cx = NONE;
      jrel_sent = 0;
      kill_cx = NONE;
      own_due = 0;
      own_checking = 0;
      pause = 0;
    end
  endtask

  // RESET AND RUN
  initial begin
    dummy = $urandom(seed);
    cx_id[0] = 0;
    cx_id[1] = 5;
    cx_id[2] = 10;
    cx_id[3] = 15;
    model_reset;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_mmu: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // SCOREBOARD, UNITS AND CONTEXT MANAGER MODEL
  integer s, cx, op, limbs, logn, c0, c1, c2, cd, cs, base0, base1, base2, dst, imm, olds, bad_bind, bad_pidx;
  integer younger_ok, oldest, any_out, want, pg, vv, port;
  reg [8*`LMF_PAGE_W-1:0] rsp_pages;

  always @(posedge clk) begin
    // defaults for pulses
    if (!rating) ret_valid_r <= 1'b0;
    own_req_valid_r <= 1'b0;

    if (reset_hold > 0) begin
      // reset in mid-traffic, then a bind and a lookup in the first cycle after it
      reset_hold = reset_hold - 1;
      if (reset_hold == 0) begin
        rst_n <= 1'b1;
        own_req_valid_r <= 1'b1;
        own_req_page_r <= 5;
        own_page = 5;
        own_due = 3;
        own_checking = 0;
        s = 0;
        bind_slot = 0;
        sl_state[0] = E_BINDING;
        sl_cx[0] = 0;
        sl_op[0] = OP_NOP;
        sl_limbs[0] = 1;
        sl_logn[0] = 10;
        sl_pidx[0] = 0;
        sl_seq[0] = 0;
        sl_serial[0] = serial_next;
        serial_next = serial_next + 1;
        sl_wake[0] = 0;
        bind_valid_r <= 1'b1;
        bind_tag_r <= 0;
        bind_uop_r <= make_uop(cx_id[0], OP_NOP, 0, 10, 0, 0, 0, 0, 0, 0);
        bind_expect_err = 0;
        for (j = 0; j < lim_five; j = j + 1) sl_cnt[j] = 0;
        sl_need[0] = 0;
        sl_fit[0] = 0;
      end
    end else if (!rst_n) begin
      // nothing is offered while in reset
    end else if (probing || rating) begin
      // the fault probe and the rate cases own the ports
    end else if ((cycle == RESET_AT) && !reset_done) begin
      reset_done = 1;
      reset_hold = 3;
      rst_n <= 1'b0;
      bind_valid_r <= 1'b0;
      rsv_req_valid_r <= 1'b0;
      xlt_req_valid_r <= 0;
      adm_req_valid_r <= 1'b0;
      jrel_valid_r <= 1'b0;
      kill_valid_r <= 1'b0;
      model_reset;
      for (i = 0; i < lim_ctx; i = i + 1) cx_wake[i] = cycle + 4200 + rnd(200);
      next_quiet = cycle + 4500;
    end else begin

      // BIND HANDSHAKE
      // A bind result comes back by tag some cycles after the transfer.
      if (bound_valid) begin
        s = bound_tag;
        if ((sl_state[s] != E_BINDING) || (sl_bind_err[s] == NONE)) begin
          fail("bind result without a bind");
        end else begin
          if (bind_err !== (sl_bind_err[s] != 0)) fail("bind_err differs from the model");
          else if (bind_err && (bind_err_code !== ((sl_bind_err[s] == BAD_UNMAPPED) ? `LMF_FAULT_UNMAPPED : `LMF_FAULT_PARAM)))
            fail("bind_err_code differs from the model");
          if (sl_bind_err[s]) begin
            sl_state[s] = E_ERRRET;
            sl_err_ret[s] = rnd(2);
          end else begin
            sl_state[s] = E_BOUND;
          end
          sl_bind_err[s] = NONE;
        end
      end else if (bind_err) begin
        fail("bind_err without a bind result");
      end
      if (bind_valid_r && bind_ready) begin
        s = bind_slot;
        bind_valid_r <= 1'b0;
        bind_slot = NONE;
        n_bind = n_bind + 1;
        sl_bind_err[s] = bind_expect_err;
        if (bind_expect_err) begin
          n_bind_err = n_bind_err + 1;
          if (bind_expect_err == BAD_PARAM) n_bind_param = n_bind_param + 1;
        end
      end

      // RESERVATION HANDSHAKE
      if (rsv_req_valid_r && rsv_req_ready) begin
        rsv_req_valid_r <= 1'b0;
        rsv_sent = 1;
      end
      if (rsv_rsp_valid) begin
        if (!rsv_sent) begin
          fail("reservation answer without a request");
        end else begin
          s = rsv_slot;
          rsv_sent = 0;
          rsv_slot = NONE;
          cx = sl_cx[s];
          if (rsv_rsp_fit) begin
            if (model_used(cx) + sl_need[s] > cx_peak[cx]) fail("writer fits beyond its context's peak");
            sl_fit[s] = 1;
            if (sl_not_fit[s]) n_fit_after = n_fit_after + 1;
            sl_state[s] = E_ISSUED;
            sl_round[s] = (rnd(8) == 0) ? 1 : 0;
            plan_translations(s, 0);
          end else begin
            n_not_fit = n_not_fit + 1;
            sl_not_fit[s] = sl_not_fit[s] + 1;
            sl_state[s] = E_BOUND;
            sl_wake[s] = cycle + 20 + rnd(60);
            // a settled refusal is exact, and stands while the entry is the oldest of its context
            if (rsv_rsp_final) begin
              n_final = n_final + 1;
              if (model_used(cx) + sl_need[s] <= cx_peak[cx]) fail("settled refusal while the model fits");
              oldest = 1;
              for (j = 0; j < lim_slots; j = j + 1) begin
                if ((j != s) && (sl_state[j] != E_FREE) && (sl_cx[j] == cx) && (sl_seq[j] < sl_seq[s])) oldest = 0;
              end
              if (oldest && !cx_kill_req[cx]) begin
                cx_kill_req[cx] = 1;
                n_quota_kill = n_quota_kill + 1;
              end
            end
          end
        end
      end

      // TRANSLATION HANDSHAKES AND ANSWERS
      for (port = 0; port < lim_ports; port = port + 1) begin
        if (xlt_rsp_valid[port]) begin
          if (o_head[port] == o_tail[port]) begin
            fail("translation answer without a request");
          end else begin
            k = port * QDEPTH + o_head[port];
            rsp_pages = xlt_rsp_pages[port*8*`LMF_PAGE_W+:8*`LMF_PAGE_W];
            check_answer(port, o_slot[k], o_opnd[k], o_limb[k], o_block[k], xlt_rsp_err[port], rsp_pages);
            sl_out[o_slot[k]] = sl_out[o_slot[k]] - 1;
            o_head[port] = (o_head[port] + 1) % QDEPTH;
          end
        end
        if (xlt_req_valid_r[port] && xlt_req_ready[port]) begin
          k = port * QDEPTH + q_head[port];
          o_slot[port*QDEPTH+o_tail[port]] = q_slot[k];
          o_opnd[port*QDEPTH+o_tail[port]] = q_opnd[k];
          o_limb[port*QDEPTH+o_tail[port]] = q_limb[k];
          o_block[port*QDEPTH+o_tail[port]] = q_block[k];
          o_tail[port] = (o_tail[port] + 1) % QDEPTH;
          sl_pend[q_slot[k]] = sl_pend[q_slot[k]] - 1;
          sl_out[q_slot[k]] = sl_out[q_slot[k]] + 1;
          q_head[port] = (q_head[port] + 1) % QDEPTH;
        end
      end

      // drop queued requests of dropped entries, then offer the next request on each port
      for (port = 0; port < lim_ports; port = port + 1) begin
        if (!(xlt_req_valid_r[port] && !xlt_req_ready[port])) begin
          k = port * QDEPTH + q_head[port];
          while ((q_head[port] != q_tail[port]) && ((q_serial[k] != sl_serial[q_slot[k]]) ||
                 (sl_state[q_slot[k]] == E_DROP))) begin
            if (q_serial[k] == sl_serial[q_slot[k]]) sl_pend[q_slot[k]] = sl_pend[q_slot[k]] - 1;
            q_head[port] = (q_head[port] + 1) % QDEPTH;
            k = port * QDEPTH + q_head[port];
          end
          if ((q_head[port] != q_tail[port]) && (rnd(4) != 0)) begin
            xlt_req_valid_r[port] <= 1'b1;
            xlt_req_tag_r[port*`LMF_TAG_W+:`LMF_TAG_W] <= q_slot[k];
            xlt_req_opnd_r[port*`LMF_OPND_W+:`LMF_OPND_W] <= q_opnd[k];
            xlt_req_limb_r[port*`LMF_CNT_W+:`LMF_CNT_W] <= q_limb[k];
            xlt_req_block_r[port*`LMF_BLOCK_IDX_W+:`LMF_BLOCK_IDX_W] <= q_block[k];
          end else begin
            xlt_req_valid_r[port] <= 1'b0;
          end
        end
      end

      // ADMISSION
      if (adm_req_valid_r && adm_req_ready) begin
        cx = adm_cx;
        adm_req_valid_r <= 1'b0;
        adm_cx = NONE;
        want = 0;
        for (j = 0; j < lim_ctx; j = j + 1) begin
          if ((j != cx) && ((cx_state[j] == C_RUN) || (cx_state[j] == C_END))) want = want + cx_peak[j];
        end
        if (want + cx_peak[cx] > PAGES) fail("admission beyond the free pool");
        cx_state[cx] = C_RUN;
        cx_seq[cx] = 0;
      end

      // JOB RELEASE
      if (jrel_valid_r && jrel_ready) begin
        jrel_valid_r <= 1'b0;
        jrel_sent = 1;
      end
      if (jrel_done) begin
        if (!jrel_sent || (jrel_cx == NONE)) begin
          fail("jrel_done without a release");
        end else begin
          cx = jrel_cx;
          if (live_of(cx) != 0) fail("job released with live versions");
          n_jrel = n_jrel + 1;
          cx_state[cx] = C_IDLE;
          cx_peak[cx] = 0;
          cx_wake[cx] = cycle + rnd(300);
          jrel_cx = NONE;
          jrel_sent = 0;
        end
      end

      // KILL
      if (kill_valid_r && kill_ack) begin
        cx = kill_cx;
        if (live_of(cx) != 0) fail("kill acknowledged with live versions");
        for (j = 0; j < lim_slots; j = j + 1) begin
          if ((sl_state[j] != E_FREE) && (sl_cx[j] == cx) && (sl_state[j] != E_ERRRET) &&
              (sl_cnt[j*5] + sl_cnt[j*5+1] + sl_cnt[j*5+2] + sl_cnt[j*5+3] + sl_cnt[j*5+4] != 0)) begin
            fail("kill acknowledged with entries holding versions");
          end
        end
        if (cycle - kill_start > kill_max) kill_max = cycle - kill_start;
        kill_valid_r <= 1'b0;
        kill_cx = NONE;
        n_kill = n_kill + 1;
        cx_state[cx] = C_IDLE;
        cx_kill_req[cx] = 0;
        cx_peak[cx] = 0;
        cx_wake[cx] = cycle + 10 + rnd(300);
      end

      // OWNER LOOKUP ANSWERS
      if (own_due != 0) begin
        own_due = own_due - 1;
        if (own_due == 0) begin
          if (!own_rsp_valid) begin
            fail("owner answer missing");
          end else if (own_checking) begin
            vv = page_owner[own_page];
            n_own = n_own + 1;
            if (own_rsp_owned !== (vv != NONE)) fail("owner table differs from the model");
            else if ((vv != NONE) && (own_rsp_ctx !== cx_id[mv_ctx[vv]])) fail("owner context differs");
            else if ((vv != NONE) && (own_rsp_committed !== (mv_state[vv] == V_COMMITTED))) fail("committed bit differs");
          end else if (own_rsp_owned) begin
            fail("page owned right after reset");
          end
        end
      end else if (own_rsp_valid) begin
        fail("owner answer without a lookup");
      end

      // QUIET POINT: no new work until everything has drained, then compare pages with the model
      if (!pause && (cycle >= next_quiet)) begin
        pause = 1;
        quiet_start = 0;
      end
      if (pause) begin
        any_out = (bind_slot != NONE) || (rsv_slot != NONE) || (jrel_cx != NONE) || (kill_cx != NONE);
        for (j = 0; j < lim_slots; j = j + 1) begin
          if ((sl_state[j] == E_BINDING) || (sl_state[j] == E_ISSUED) || (sl_state[j] == E_DONE) || (sl_state[j] == E_DROP) ||
              (sl_state[j] == E_ERRRET) || (sl_state[j] == E_RSV)) any_out = 1;
        end
        for (j = 0; j < lim_ctx; j = j + 1) if (cx_kill_req[j] || (cx_state[j] == C_KILL)) any_out = 1;
        if (any_out) begin
          quiet_start = 0;
        end else if (quiet_start == 0) begin
          quiet_start = cycle;
          quiet_page = 0;
        end else if (cycle > quiet_start + 300) begin
          if (quiet_page == 0) begin
            if (free_pages != PAGES - owned_pages(0)) begin
              $display("ERROR cycle %0d: free %0d, model owned %0d", cycle, free_pages, owned_pages(0));
              errors = errors + 1;
            end
          end
          if ((own_due == 0) && (quiet_page < PAGES)) begin
            own_req_valid_r <= 1'b1;
            own_req_page_r <= quiet_page;
            own_page = quiet_page;
            own_due = 3;
            own_checking = 1;
            quiet_page = quiet_page + 1;
          end else if ((own_due == 0) && (quiet_page == PAGES)) begin
            pause = 0;
            n_quiet = n_quiet + 1;
            next_quiet = cycle + QUIET_EVERY;
          end
        end
      end

      // CONTEXT MANAGER: admission, job end and kills
      for (j = 0; j < lim_ctx; j = j + 1) begin
        case (cx_state[j])
          C_IDLE: begin
            if (!pause && (adm_cx == NONE) && (cycle >= cx_wake[j]) && (cycle < RUN_CYCLES)) begin
              cx_state[j] = C_ADMIT;
              cx_peak[j] = 20 + rnd(45);
              cx_logn[j] = 10 + rnd(3);
              cx_left[j] = 8 + rnd(40);
              adm_cx = j;
              adm_req_valid_r <= 1'b1;
              adm_req_ctx_r <= cx_id[j];
              adm_req_pages_r <= cx_peak[j];
            end
          end
          C_RUN: if (cx_left[j] == 0) cx_state[j] = C_END;
          C_END: begin
            olds = 0;
            for (s = 0; s < lim_slots; s = s + 1) if ((sl_state[s] != E_FREE) && (sl_cx[s] == j)) olds = 1;
            if (!olds && (jrel_cx == NONE) && !cx_kill_req[j]) begin
              cx_state[j] = C_JREL;
              jrel_cx = j;
              model_unmap_all(j);
              jrel_valid_r <= 1'b1;
              jrel_ctx_r <= cx_id[j];
            end
          end
          default: ;
        endcase
        // start a requested kill once no bind of the context is under way
        k = 0;
        for (s = 0; s < lim_slots; s = s + 1) if ((sl_state[s] == E_BINDING) && (sl_cx[s] == j)) k = 1;
        if (cx_kill_req[j] && (kill_cx == NONE) && (k == 0) &&
            ((rsv_slot == NONE) || (sl_cx[rsv_slot] != j)) && (cx_state[j] != C_JREL) && (cx_state[j] != C_ADMIT)) begin
          kill_cx = j;
          kill_start = cycle;
          kill_valid_r <= 1'b1;
          kill_ctx_r <= cx_id[j];
          cx_state[j] = C_KILL;
          cx_kill_req[j] = 0;
          model_unmap_all(j);
          for (s = 0; s < lim_slots; s = s + 1) begin
            if ((sl_state[s] != E_FREE) && (sl_cx[s] == j) && (sl_state[s] != E_ERRRET)) begin
              sl_state[s] = E_DROP;
              sl_wake[s] = cycle + rnd(60);
            end
          end
        end
      end

      // RANDOM KILLS AND ABORTS
      if (!pause && (rnd(20000) == 0)) begin
        j = rnd(NCTX);
        if (cx_state[j] == C_RUN) cx_kill_req[j] = 1;
      end

      // ISSUE: one slot looked at per cycle
      issue_rr = (issue_rr + 1) % SLOTS;
      for (s = issue_rr; s < issue_rr + 1; s = s + 1) begin
        if ((sl_state[s] == E_BOUND) && (cycle >= sl_wake[s]) && !pause) begin
          cx = sl_cx[s];
          // RAW: every source version produced clean
          younger_ok = 1;
          for (j = 0; j < lim_three; j = j + 1) begin
            for (k = 0; k < sl_cnt[s*5+j]; k = k + 1) begin
              if (mv_state[sl_ver[s*40+j*8+k]] != V_COMMITTED) younger_ok = 0;
            end
          end
          // WAW and program-order grants: no older unretired writer of the same handles or waiting writer
          oldest = 1;
          for (j = 0; j < lim_slots; j = j + 1) begin
            if ((j != s) && (sl_state[j] != E_FREE) && (sl_cx[j] == cx) && (sl_seq[j] < sl_seq[s])) begin
              oldest = 0;
              if ((sl_op[j] == OP_FREE) || (sl_cnt[j*5+3] != 0)) begin
                for (k = 0; k < sl_limbs[j]; k = k + 1) begin
                  for (i = 0; i < sl_limbs[s]; i = i + 1) begin
                    if (((sl_dst[j] + k) & 255) == ((sl_dst[s] + i) & 255) &&
                        ((sl_op[s] == OP_FREE) || (sl_cnt[s*5+3] != 0))) younger_ok = 0;
                  end
                end
                if ((sl_state[j] == E_BOUND) && (sl_need[j] != 0) && (sl_need[s] != 0)) younger_ok = 0;
              end
            end
          end
          if (younger_ok) begin
            if ((sl_need[s] != 0) && (rsv_slot == NONE)) begin
              rsv_slot = s;
              sl_state[s] = E_RSV;
              rsv_req_valid_r <= 1'b1;
              rsv_req_tag_r <= s;
            end else if (sl_need[s] == 0) begin
              sl_state[s] = E_ISSUED;
              sl_round[s] = 0;
              plan_translations(s, 0);
            end
          end
        end
      end

      // COMPLETION: every translation answered, maybe one reissue round, then retire after a while
      for (s = 0; s < lim_slots; s = s + 1) begin
        if ((sl_state[s] == E_ISSUED) && (sl_pend[s] == 0) && (sl_out[s] == 0)) begin
          if (sl_round[s] != 0) begin
            sl_round[s] = 0;
            n_reissue = n_reissue + 1;
            plan_translations(s, 1);
          end else begin
            sl_state[s] = E_DONE;
            sl_wake[s] = cycle + rnd(40);
            sl_commit[s] = (rnd(150) != 0) ? 1 : 0;
          end
        end
      end

      // RETIRE: one per cycle, rotating over the slots
      begin : retire_pick
        for (i = 0; i < lim_slots; i = i + 1) begin
          s = (ret_rr + i) % SLOTS;
          if ((cycle >= sl_wake[s]) && ((rsv_slot == NONE) || (sl_cx[rsv_slot] != sl_cx[s])) &&
              (((sl_state[s] == E_DONE)) ||
              ((sl_state[s] == E_DROP) && (sl_pend[s] == 0) && (sl_out[s] == 0)) || (sl_state[s] == E_ERRRET))) begin
            ret_rr = s + 1;
            if (sl_state[s] == E_ERRRET) begin
              if (sl_err_ret[s]) begin
                ret_valid_r <= 1'b1;
                ret_tag_r <= s;
                ret_commit_r <= 1'b0;
              end
              sl_state[s] = E_FREE;
            end else begin
              ret_valid_r <= 1'b1;
              ret_tag_r <= s;
              ret_commit_r <= (sl_state[s] == E_DONE) ? sl_commit[s] : 1'b0;
              n_ret = n_ret + 1;
              if ((sl_state[s] == E_DONE) && !sl_commit[s]) begin
                n_discard = n_discard + 1;
                if (cx_state[sl_cx[s]] != C_KILL) cx_kill_req[sl_cx[s]] = 1;
              end
              model_retire(s, (sl_state[s] == E_DONE) ? sl_commit[s] : 0);
            end
            disable retire_pick;
          end
        end
      end

      // DISPATCH: one new micro-operation when the bind port is free
      if ((bind_slot == NONE) && !pause) begin
        cx = rnd(NCTX);
        s = rnd(SLOTS);
        olds = 0;
        for (j = 0; j < lim_slots; j = j + 1) if ((sl_state[j] != E_FREE) && (sl_cx[j] == cx)) olds = olds + 1;
        if ((cx_state[cx] == C_RUN) && !cx_kill_req[cx] && (sl_state[s] == E_FREE) && (olds < 8) &&
            (cx_left[cx] > 0)) begin
          logn = cx_logn[cx];
          limbs = 1 + rnd((logn == 12) ? 2 : 3);
          k = rnd(100);
          imm = 0;
          base0 = 0;
          base1 = 0;
          base2 = 0;
          dst = rnd(HMAX - limbs + 1);
          bad_bind = 0;
          bad_pidx = 0;
          if (k < 22) begin
            op = OP_LOAD;
            imm = (rnd(4) == 0) ? 1 : 0;
          end
          else if (k < 36) op = OP_ADD;
          else if (k < 42) op = OP_MUL;
          else if (k < 48) op = OP_MAC;
          else if (k < 56) op = OP_NTT;
          else if (k < 62) op = OP_COPY;
          else if (k < 72) op = OP_STORE;
          else if (k < 84) op = OP_FREE;
          else if (k < 88) op = OP_BCONV;
          else if (k < 92) op = OP_DECOMP;
          else if (k < 96) op = OP_NOP;
          else if (k < 99) op = OP_STORE;
          else op = OP_ADD;
          if ((op == OP_NTT) && (logn == 12)) op = OP_COPY;
          if ((op == OP_BCONV) || (op == OP_DECOMP)) limbs = (op == OP_BCONV) ? 1 : limbs;
          shape(op, limbs, c0, c1, c2, cd, cs);
          // sources that the model can bind, or one deliberately unmapped run
          if (k >= 99) k = ((n_bind_param == 0) || (rnd(2) == 0)) ? 99 : rnd(99);
          if (k >= 99) begin
            bad_bind = 1;
            base0 = BAD_HANDLE;
            base1 = 0;
            // Half of them name mapped runs under the wrong prime index instead, and all of them
            // until one such bind has been refused, because they are rare and the run needs one.
            if ((n_bind_param == 0) || (rnd(2) == 0)) begin
              base0 = find_run(cx, c0, logn, 0);
              base1 = find_run(cx, c1, logn, 0);
              if ((base0 == NONE) || (base1 == NONE)) begin
                base0 = BAD_HANDLE;
                base1 = 0;
              end else begin
                bad_pidx = 1;
              end
            end
          end else begin
            if (c0 > 0) base0 = find_run(cx, c0, logn, (op == OP_BCONV) ? 1 : 0);
            if (c1 > 0) base1 = find_run(cx, c1, logn, 0);
            if (c2 > 0) base2 = find_run(cx, c2, logn, 0);
            if ((base0 == NONE) || (base1 == NONE) || (base2 == NONE)) begin
              op = OP_LOAD;
              // a BCONV source is a limb of the second prime
              imm = (rnd(3) == 0) ? 1 : 0;
              shape(op, limbs, c0, c1, c2, cd, cs);
              base0 = 0;
              base1 = 0;
              base2 = 0;
            end
          end
          // stay within the declared peak, as a correct job does, except now and then
          shape(op, limbs, c0, c1, c2, cd, cs);
          if ((op != OP_FREE) && (program_pages(cx) + (cd + cs) * pages_per_limb(logn) > cx_peak[cx]) &&
              (rnd(40) != 0)) begin
            op = OP_FREE;
            bad_pidx = 0;
            base0 = 0;
            base1 = 0;
            base2 = 0;
            limbs = 1;
            dst = rnd(HMAX);
            for (j = 0; j < lim_handles; j = j + 1) if (h_latest[cx*256+((dst+j)%HMAX)] != NONE) i = (dst + j) % HMAX;
            dst = i;
          end
          if (op == OP_FREE) begin
            base0 = 0;
            if (limbs > HMAX - dst) limbs = HMAX - dst;
          end
          bind_slot = s;
          sl_state[s] = E_BINDING;
          sl_cx[s] = cx;
          sl_op[s] = op;
          sl_limbs[s] = limbs;
          sl_logn[s] = logn;
          sl_pidx[s] = (op == OP_LOAD) ? imm : 0;
          sl_dst[s] = dst;
          sl_src[s*3] = base0;
          sl_src[s*3+1] = base1;
          sl_src[s*3+2] = base2;
          sl_seq[s] = cx_seq[cx];
          cx_seq[cx] = cx_seq[cx] + 1;
          sl_serial[s] = serial_next;
          serial_next = serial_next + 1;
          sl_wake[s] = cycle + ((rnd(6) == 0) ? 200 + rnd(600) : rnd(30));
          sl_pend[s] = 0;
          sl_out[s] = 0;
          sl_fit[s] = 0;
          sl_not_fit[s] = 0;
          sl_need[s] = 0;
          cx_left[cx] = cx_left[cx] - 1;
          bind_valid_r <= 1'b1;
          bind_tag_r <= s;
          bind_uop_r <= make_uop(cx_id[cx], op, limbs - 1, logn, dst, base0, base1, base2,
                                 (op == OP_LOAD) ? imm : bad_pidx, (op == OP_BCONV) ? 1 : 0);
          // The model binds now. The DUT drops superseded versions during its bind steps, before
          // the handshake, so a model that waited for the handshake would lag it.
          bind_expect_err = bind_bad(cx, op, limbs, logn, base0, base1, base2, (op == OP_BCONV) ? 1 : 0, bad_pidx);
          for (j = 0; j < lim_five; j = j + 1) sl_cnt[s*5+j] = 0;
          if (!bind_expect_err) model_bind(s);
          // A refused bind faults its context, so nothing more of the context is offered.
          else cx_kill_req[cx] = 1;
        end
      end
    end
  end

  // FAULT PROBE MONITOR
  integer probe_bind_errs = 0;
  integer probe_faults = 0;
  integer probe_ctx = NONE;
  reg [31:0] probe_info = 32'd0;

  always @(posedge clk) begin
    if (probing && bind_err) probe_bind_errs = probe_bind_errs + 1;
    if (probing && flt_valid) begin
      probe_faults = probe_faults + 1;
      probe_ctx = flt_ctx;
      probe_info = flt_info;
    end
  end

  // KILLED ADMISSION HEAD
  // Context B asks for more pages than A leaves free, and B is then killed. B's request must be
  // answered within KILL_ANSWER_LIMIT cycles of the kill and reserve nothing, so that B's kill can
  // end while A still holds its pages. The whole pool is admitted to a third context at the end.
  localparam KILL_ANSWER_LIMIT = 8;
  localparam HANDSHAKE_LIMIT = 3000;
  localparam HOLDER_PAGES = PAGES - 8;
  localparam WAITER_PAGES = 32;
  integer waiter_answered = 0;

  task probe_admit(input integer ctx, input integer pages, input integer limit, output integer taken);
    integer waited;
    begin
      adm_req_valid_r <= 1'b1;
      adm_req_ctx_r <= ctx[`LMF_CTX_W-1:0];
      adm_req_pages_r <= pages[11:0];
      waited = 0;
      @(posedge clk);
      while (!adm_req_ready && (waited < limit)) begin
        @(posedge clk);
        waited = waited + 1;
      end
      taken = adm_req_ready;
      if (taken) adm_req_valid_r <= 1'b0;
    end
  endtask

  task probe_release(input integer ctx);
    integer waited;
    begin
      jrel_valid_r <= 1'b1;
      jrel_ctx_r <= ctx[`LMF_CTX_W-1:0];
      @(posedge clk);
      while (!jrel_ready) @(posedge clk);
      jrel_valid_r <= 1'b0;
      waited = 0;
      while (!jrel_done && (waited < HANDSHAKE_LIMIT)) begin
        @(posedge clk);
        waited = waited + 1;
      end
      if (!jrel_done) fail("job release not done");
    end
  endtask

  task probe_killed_head;
    integer taken;
    integer waited;
    begin
      probe_admit(cx_id[0], HOLDER_PAGES, 50, taken);
      if (!taken) fail("holder not admitted to a free pool");

      // the waiter must not fit
      probe_admit(cx_id[1], WAITER_PAGES, 300, taken);
      if (taken) fail("admission beyond the free pool");

      // kill of the waiter
      kill_valid_r <= 1'b1;
      kill_ctx_r <= cx_id[1][`LMF_CTX_W-1:0];
      waited = 0;
      @(posedge clk);
      while (!adm_req_ready && (waited < KILL_ANSWER_LIMIT)) begin
        @(posedge clk);
        waited = waited + 1;
      end
      if (adm_req_ready) begin
        adm_req_valid_r <= 1'b0;
        waiter_answered = 1;
      end else begin
        fail("request of a killed context not answered");
      end

      if (waiter_answered) begin
        // The context manager returns an answer that came after the kill.
        probe_release(cx_id[1]);
        waited = 0;
        while (!kill_ack && (waited < HANDSHAKE_LIMIT)) begin
          @(posedge clk);
          waited = waited + 1;
        end
        if (!kill_ack) fail("kill of the waiter not acknowledged");
        kill_valid_r <= 1'b0;
        @(posedge clk);

        probe_release(cx_id[0]);
        probe_admit(cx_id[3], PAGES, 50, taken);
        if (!taken) fail("pool not whole after the killed waiter");
        else probe_release(cx_id[3]);
      end
      if (fatal) fail("fatal raised by the killed waiter");
    end
  endtask

  // RATE CASES
  // Binds go back to back on the port. A micro-operation with nothing to bind must be taken in
  // every cycle, and the limb steps of consecutive micro-operations must follow one another with
  // no idle cycle between them.
  integer rate_results = 0;
  integer rate_errors = 0;
  integer rate_unmapped = 0;
  integer rate_first_result = NONE;
  integer rate_last_result = NONE;
  integer rate_steps = 0;
  integer rate_first_step = NONE;
  integer rate_last_step = NONE;
  integer rate_first_bind = NONE;
  integer rate_last_bind = NONE;
  integer rate_ret_head = 0;
  integer rate_ret_tail = 0;
  integer rate_ret_tag[0:255];
  integer rate_retire = 0;  // retire every clean result, in order, one per cycle
  integer rate_result_err[0:SLOTS-1];
  integer rate_result_code[0:SLOTS-1];

  always @(posedge clk) begin
    if (rating) begin
      if (bound_valid) begin
        rate_results = rate_results + 1;
        if (rate_first_result == NONE) rate_first_result = cycle;
        rate_last_result = cycle;
        rate_result_err[bound_tag] = bind_err;
        rate_result_code[bound_tag] = bind_err_code;
        if (bind_err) rate_errors = rate_errors + 1;
        if (bind_err && (bind_err_code == `LMF_FAULT_UNMAPPED)) rate_unmapped = rate_unmapped + 1;
        if (!bind_err) begin
          rate_ret_tag[rate_ret_tail%256] = bound_tag;
          rate_ret_tail = rate_ret_tail + 1;
        end
      end
      if (dut.bind_step_valid && dut.bind_step_ready) begin
        rate_steps = rate_steps + 1;
        if (rate_first_step == NONE) rate_first_step = cycle;
        rate_last_step = cycle;
      end
      ret_valid_r <= 1'b0;
      if (rate_retire && (rate_ret_head != rate_ret_tail)) begin
        ret_valid_r <= 1'b1;
        ret_tag_r <= rate_ret_tag[rate_ret_head%256];
        ret_commit_r <= 1'b0;
        rate_ret_head = rate_ret_head + 1;
      end
    end
  end

  task automatic rate_reset;
    begin
      rate_results = 0;
      rate_errors = 0;
      rate_unmapped = 0;
      rate_first_result = NONE;
      rate_last_result = NONE;
      rate_steps = 0;
      rate_first_step = NONE;
      rate_last_step = NONE;
      rate_first_bind = NONE;
      rate_last_bind = NONE;
    end
  endtask

  task automatic rate_bind(input integer tag, input [`LMF_UOP_W-1:0] uop);
    begin
      bind_valid_r <= 1'b1;
      bind_tag_r <= tag;
      bind_uop_r <= uop;
      @(posedge clk);
      while (!bind_ready) @(posedge clk);
      if (rate_first_bind == NONE) rate_first_bind = cycle;
      rate_last_bind = cycle;
    end
  endtask

  task automatic rate_drain(input integer results);
    integer waited;
    begin
      bind_valid_r <= 1'b0;
      waited = 0;
      while ((rate_results < results) && (waited < 500)) begin
        @(posedge clk);
        waited = waited + 1;
      end
      rate_retire = 1;
      while ((rate_ret_head != rate_ret_tail) && (waited < 1000)) begin
        @(posedge clk);
        waited = waited + 1;
      end
      repeat (60) @(posedge clk);
      if (rate_results != results) fail("rate case lost a bind result");
    end
  endtask

  task automatic rate_cases;
    integer n;
    integer c;
    begin
      rating = 1;
      rate_retire = 1;

      // NOPs of 8 contexts, 96 of them over the 32 tags, each retired as its result comes back
      rate_reset;
      for (n = 0; n < 96; n = n + 1) rate_bind(n % SLOTS, make_uop(n % 8, OP_NOP, 0, 10, 0, 0, 0, 0, 0, 0));
      rate_drain(96);
      $display("tb_mmu: rate, 96 NOPs taken in %0d cycles, results in %0d cycles",
               rate_last_bind - rate_first_bind + 1, rate_last_result - rate_first_result + 1);
      if (rate_last_bind - rate_first_bind != 95) fail("NOPs not taken at one per cycle");
      if (rate_last_result - rate_first_result != 95) fail("NOP results not at one per cycle");
      if (rate_errors != 0) fail("NOP bind refused");

      // Each context loads four limbs and adds them to themselves in the next micro-operation, so
      // the sources of the add must see the versions that the load bound a cycle before. Retires
      // wait until every result is back, because retire steps go ahead of bind steps.
      rate_reset;
      rate_retire = 0;
      for (c = 0; c < 8; c = c + 1) begin
        rate_bind(2 * c, make_uop(c, OP_LOAD, 3, 10, 100, 0, 0, 0, 0, 0));
        rate_bind(2 * c + 1, make_uop(c, OP_ADD, 3, 10, 110, 100, 100, 0, 0, 0));
      end
      rate_drain(16);
      $display("tb_mmu: rate, %0d limb steps of 16 micro-operations sent in %0d cycles",
               rate_steps, rate_last_step - rate_first_step + 1);
      if (rate_steps != 8 * (4 + 12)) fail("limb steps missing");
      if (rate_last_step - rate_first_step + 1 != rate_steps) fail("idle cycle between limb steps");
      if (rate_errors != 0) fail("add right behind its load did not find the loaded versions");

      // A FREE and a STORE of the freed handles right behind it, which must find them unmapped
      rate_reset;
      rate_retire = 0;
      rate_bind(20, make_uop(3, OP_FREE, 3, 10, 110, 0, 0, 0, 0, 0));
      rate_bind(21, make_uop(3, OP_STORE, 3, 10, 0, 110, 0, 0, 0, 0));
      rate_drain(2);
      if ((rate_result_err[20] != 0) || (rate_result_err[21] != 1) ||
          (rate_result_code[21] != `LMF_FAULT_UNMAPPED))
        fail("STORE right behind a FREE of its handles was not refused as unmapped");
      if (rate_last_step - rate_first_step + 1 != rate_steps) fail("idle cycle between limb steps");

      rate_retire = 0;
      rating = 0;
      if (fatal) fail("fatal raised in the rate cases");
    end
  endtask

  // FINISH
  initial begin
    wait (cycle == RUN_CYCLES);
    wait ((cx_state[0] == C_IDLE) && (cx_state[1] == C_IDLE) && (cx_state[2] == C_IDLE) && (cx_state[3] == C_IDLE) &&
          (kill_cx == NONE) || (cycle > RUN_CYCLES + 60000));
    repeat (500) @(posedge clk);
    if (free_pages != PAGES) begin
      $display("ERROR: %0d pages free at the end, model owns %0d", free_pages, owned_pages(0));
      errors = errors + 1;
    end
    if (fatal) fail("fatal raised");
    if (flt_valid) fail("control fault reported");

    // FAULT CONTEXT
    // A double error forced on the latest word that a source bind reads fails the bind and is
    // reported against the bind's own context, handle and table, with no fatal error.
    probing = 1;
    @(posedge clk);
    bind_tag_r <= 0;
    bind_uop_r <= make_uop(cx_id[PROBE_CX], OP_STORE, 0, 10, 0, PROBE_HANDLE, 0, 0, 0, 0);
    bind_valid_r <= 1'b1;
    force dut.u_ctl.latest_bad_raw = 1'b1;
    @(posedge clk);
    while (!bind_ready) @(posedge clk);
    bind_valid_r <= 1'b0;
    while (!bound_valid) @(posedge clk);
    release dut.u_ctl.latest_bad_raw;
    repeat (40) @(posedge clk);
    if (probe_bind_errs != 1) fail("forced double error did not fail exactly one bind");
    if (probe_faults != 1) fail("forced double error not reported exactly once");
    if (probe_ctx != cx_id[PROBE_CX]) fail("fault reported against another context");
    if (probe_info !== {`LMF_MMU_TBL_LATEST, 16'd0, cx_id[PROBE_CX][`LMF_CTX_W-1:0], PROBE_HANDLE[`LMF_HANDLE_W-1:0]})
      fail("fault detail does not name the latest word of the handle");
    if (fatal) fail("fatal raised by a source bind");
    probe_killed_head;
    probing = 0;
    rate_cases;
    $display("tb_mmu: binds %0d (refused %0d, %0d of them on a prime index), retires %0d (discarded %0d), kills %0d (quota %0d), releases %0d",
             n_bind, n_bind_err, n_bind_param, n_ret, n_discard, n_kill, n_quota_kill, n_jrel);
    $display("tb_mmu: translations %0d, allocations %0d, repeats %0d, reissues %0d, bad requests %0d",
             n_xlt, n_alloc, n_repeat, n_reissue, n_bad_xlt);
    $display("tb_mmu: settled refusals %0d, killed waiter answered %0d", n_final, waiter_answered);
    $display("tb_mmu: not fit %0d, fit later %0d, FREE behind a reader %0d, quiet checks %0d, lookups %0d, longest kill %0d",
             n_not_fit, n_fit_after, n_free_behind, n_quiet, n_own, kill_max);
    if ((n_bind_err == 0) || (n_bind_param == 0) || (n_bind_param == n_bind_err) || (n_kill < 3) || (n_jrel < 5) || (n_not_fit == 0) || (n_fit_after == 0) ||
        (n_free_behind == 0) || (n_quiet < 3) || (n_reissue == 0) || (n_repeat == 0) || (n_discard == 0) ||
        (n_bad_xlt == 0)) begin
      $display("FAIL tb_mmu: a scenario was not reached");
    end else if (errors != 0) begin
      $display("FAIL tb_mmu: %0d errors", errors);
    end else begin
      $display("PASS tb_mmu");
    end
    $finish;
  end

endmodule
