// Scoreboard bench with models of its neighbours and a program-order reference.
`include "lmf_defs.vh"

module sb_bench (
    input wire clk,
    input wire rst_n
);

  localparam UOP_W = `LMF_UOP_W;
  localparam TAG_W = `LMF_TAG_W;
  localparam CTX_W = `LMF_CTX_W;
  localparam CTXS = `LMF_CTXS;
  localparam SLOTS = `LMF_WINDOW;
  localparam PORTS = 6;
  localparam CREDIT = `LMF_CTX_CREDIT;
  localparam MAX_SEQ = 6144;
  localparam MAX_VER = 12288;
  localparam HANDLES = 32;
  localparam QUEUE = 2048;
  localparam RSV_OPEN = 64;
  localparam UNIT_DEPTH = 2;

  // sequence record kinds and states
  localparam K_OP = 0;
  localparam K_BEGIN = 1;
  localparam S_QUEUED = 0;
  localparam S_OFFERED = 1;
  localparam S_DISPATCHED = 2;
  localparam S_BOUND = 3;
  localparam S_FAILED = 4;
  localparam S_RETIRED = 5;
  localparam S_DROPPED = 6;

  // version states in the memory manager model
  localparam V_WRITING = 1;
  localparam V_LIVE = 2;
  localparam V_DEAD = 3;

  // context phases in the context manager model
  localparam C_IDLE = 0;
  localparam C_RUN = 1;
  localparam C_RELEASE = 2;
  localparam C_DRAIN = 3;

  // =====================================================================
  // DUT
  // =====================================================================
  reg                            disp_valid;
  wire                           disp_ready;
  reg  [              UOP_W-1:0] disp_uop;
  wire [               CTXS-1:0] sb_ctx_credit;
  wire [               CTXS-1:0] sb_ctx_empty;
  wire [              PORTS-1:0] iss_valid;
  reg  [              PORTS-1:0] iss_ready;
  wire [        PORTS*UOP_W-1:0] iss_uop;
  wire [        PORTS*TAG_W-1:0] iss_tag;
  wire [              PORTS-1:0] iss_retry;
  reg  [              PORTS-1:0] cpl_valid;
  reg  [        PORTS*TAG_W-1:0] cpl_tag;
  reg  [PORTS*`LMF_STATUS_W-1:0] cpl_status;
  wire                           bind_valid;
  reg                            bind_ready;
  wire [              TAG_W-1:0] bind_tag;
  wire [              UOP_W-1:0] bind_uop;
  reg                            bound_valid;
  reg  [              TAG_W-1:0] bound_tag;
  reg                            bind_err;
  reg  [       `LMF_FAULT_W-1:0] bind_err_code;
  wire                           rsv_req_valid;
  reg                            rsv_req_ready;
  wire [              TAG_W-1:0] rsv_req_tag;
  reg                            rsv_rsp_valid;
  reg                            rsv_rsp_fit;
  wire                           ret_valid;
  wire [              TAG_W-1:0] ret_tag;
  wire                           ret_commit;
  wire                           jend_valid;
  wire [              CTX_W-1:0] jend_ctx;
  reg                            kill_valid;
  reg  [              CTX_W-1:0] kill_ctx;
  wire                           kill_ack;
  wire                           flt_valid;
  wire [              CTX_W-1:0] flt_ctx;
  wire [       `LMF_FAULT_W-1:0] flt_code;
  wire [                   31:0] flt_info;
  wire                           evt_retry;
  wire                           evt_retire_clean;

  lmf_sb_top u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .disp_valid      (disp_valid),
      .disp_ready      (disp_ready),
      .disp_uop        (disp_uop),
      .sb_ctx_credit   (sb_ctx_credit),
      .sb_ctx_empty    (sb_ctx_empty),
      .mau_iss_valid   (iss_valid[0]),
      .mau_iss_ready   (iss_ready[0]),
      .mau_iss_uop     (iss_uop[0*UOP_W+:UOP_W]),
      .mau_iss_tag     (iss_tag[0*TAG_W+:TAG_W]),
      .mau_iss_retry   (iss_retry[0]),
      .mau_cpl_valid   (cpl_valid[0]),
      .mau_cpl_tag     (cpl_tag[0*TAG_W+:TAG_W]),
      .mau_cpl_status  (cpl_status[0*3+:3]),
      .ntt_iss_valid   (iss_valid[1]),
      .ntt_iss_ready   (iss_ready[1]),
      .ntt_iss_uop     (iss_uop[1*UOP_W+:UOP_W]),
      .ntt_iss_tag     (iss_tag[1*TAG_W+:TAG_W]),
      .ntt_iss_retry   (iss_retry[1]),
      .ntt_cpl_valid   (cpl_valid[1]),
      .ntt_cpl_tag     (cpl_tag[1*TAG_W+:TAG_W]),
      .ntt_cpl_status  (cpl_status[1*3+:3]),
      .perm_iss_valid  (iss_valid[2]),
      .perm_iss_ready  (iss_ready[2]),
      .perm_iss_uop    (iss_uop[2*UOP_W+:UOP_W]),
      .perm_iss_tag    (iss_tag[2*TAG_W+:TAG_W]),
      .perm_iss_retry  (iss_retry[2]),
      .perm_cpl_valid  (cpl_valid[2]),
      .perm_cpl_tag    (cpl_tag[2*TAG_W+:TAG_W]),
      .perm_cpl_status (cpl_status[2*3+:3]),
      .scale_iss_valid (iss_valid[3]),
      .scale_iss_ready (iss_ready[3]),
      .scale_iss_uop   (iss_uop[3*UOP_W+:UOP_W]),
      .scale_iss_tag   (iss_tag[3*TAG_W+:TAG_W]),
      .scale_iss_retry (iss_retry[3]),
      .scale_cpl_valid (cpl_valid[3]),
      .scale_cpl_tag   (cpl_tag[3*TAG_W+:TAG_W]),
      .scale_cpl_status(cpl_status[3*3+:3]),
      .dma_iss_valid   (iss_valid[4]),
      .dma_iss_ready   (iss_ready[4]),
      .dma_iss_uop     (iss_uop[4*UOP_W+:UOP_W]),
      .dma_iss_tag     (iss_tag[4*TAG_W+:TAG_W]),
      .dma_iss_retry   (iss_retry[4]),
      .dma_cpl_valid   (cpl_valid[4]),
      .dma_cpl_tag     (cpl_tag[4*TAG_W+:TAG_W]),
      .dma_cpl_status  (cpl_status[4*3+:3]),
      .key_iss_valid   (iss_valid[5]),
      .key_iss_ready   (iss_ready[5]),
      .key_iss_uop     (iss_uop[5*UOP_W+:UOP_W]),
      .key_iss_tag     (iss_tag[5*TAG_W+:TAG_W]),
      .key_iss_retry   (iss_retry[5]),
      .key_cpl_valid   (cpl_valid[5]),
      .key_cpl_tag     (cpl_tag[5*TAG_W+:TAG_W]),
      .key_cpl_status  (cpl_status[5*3+:3]),
      .bind_valid      (bind_valid),
      .bind_ready      (bind_ready),
      .bind_tag        (bind_tag),
      .bind_uop        (bind_uop),
      .bound_valid     (bound_valid),
      .bound_tag       (bound_tag),
      .bind_err        (bind_err),
      .bind_err_code   (bind_err_code),
      .rsv_req_valid   (rsv_req_valid),
      .rsv_req_ready   (rsv_req_ready),
      .rsv_req_tag     (rsv_req_tag),
      .rsv_rsp_valid   (rsv_rsp_valid),
      .rsv_rsp_fit     (rsv_rsp_fit),
      .rsv_rsp_final   (1'b1),
      .ret_valid       (ret_valid),
      .ret_tag         (ret_tag),
      .ret_commit      (ret_commit),
      .jend_valid      (jend_valid),
      .jend_ctx        (jend_ctx),
      .kill_valid      (kill_valid),
      .kill_ctx        (kill_ctx),
      .kill_ack        (kill_ack),
      .flt_valid       (flt_valid),
      .flt_ctx         (flt_ctx),
      .flt_code        (flt_code),
      .flt_info        (flt_info),
      .evt_retry       (evt_retry),
      .evt_retire_clean(evt_retire_clean)
  );

  // =====================================================================
  // STATE
  // =====================================================================
  integer errors;
  integer cycle;

  // Loop bounds are variables so that Verilator keeps the loops rolled, which keeps the build
  // small.
  integer slot_count;
  integer ctx_count;
  integer port_count;
  integer handle_count;
  integer operand_count;

  // knobs
  integer rate_residue;  // per mille of unit runs
  integer rate_fault;  // per mille, UNCORR, BUSERR or ADDR
  integer rate_abort;  // per 100,000 cycles, host abort of a running job
  integer max_latency;
  integer ready_pct;  // unit, bind and reservation port readiness
  integer disp_pct;
  integer unit_hold[0:PORTS-1];
  integer unit_depth[0:PORTS-1];
  integer quota_allowed[0:CTXS-1];
  integer exact_timing;  // no random stalls, for directed cases
  integer abort_latency;  // cycles from a kill to the units' aborts
  integer kill_delay;  // cycles from a fault report to its kill
  integer ret_delay;  // cycles from a retire pulse to its effect in the memory manager
  integer release_period;  // cycles per version of the release engine, 0 credits at once
  integer kill_at[0:CTXS-1];  // cycle of a directed host abort

  // sequence records
  reg [UOP_W-1:0] s_uop[0:MAX_SEQ-1];
  integer s_kind[0:MAX_SEQ-1];
  integer s_op[0:MAX_SEQ-1];
  integer s_cnt[0:MAX_SEQ-1];
  integer s_logn[0:MAX_SEQ-1];
  integer s_prepared[0:MAX_SEQ-1];
  integer s_ctx[0:MAX_SEQ-1];
  integer s_peak[0:MAX_SEQ-1];
  integer s_port[0:MAX_SEQ-1];
  integer s_writes[0:MAX_SEQ-1];
  integer s_alloc[0:MAX_SEQ-1];
  integer s_free[0:MAX_SEQ-1];
  integer s_barrier[0:MAX_SEQ-1];
  integer s_job_end[0:MAX_SEQ-1];
  integer s_rd_lo[0:MAX_SEQ-1][0:2];
  integer s_rd_n[0:MAX_SEQ-1][0:2];
  integer s_dst_lo[0:MAX_SEQ-1];
  integer s_dst_n[0:MAX_SEQ-1];
  integer s_pages[0:MAX_SEQ-1];
  integer s_state[0:MAX_SEQ-1];
  integer s_tag[0:MAX_SEQ-1];
  integer s_launches[0:MAX_SEQ-1];
  integer s_residues[0:MAX_SEQ-1];
  integer s_reissue_due[0:MAX_SEQ-1];
  integer s_running[0:MAX_SEQ-1];
  integer s_expect[0:MAX_SEQ-1];  // -1 none, else ret_commit
  integer s_reserved[0:MAX_SEQ-1];
  integer s_rsv_open[0:MAX_SEQ-1];
  integer s_rsv_asks[0:MAX_SEQ-1];
  integer s_lat[0:MAX_SEQ-1][0:1];  // forced latency per run
  integer s_force[0:MAX_SEQ-1][0:1];  // forced status per run
  integer s_bind_param[0:MAX_SEQ-1];  // refused at binding as a degree or prime mismatch
  integer s_bind_code[0:MAX_SEQ-1];  // fault code of a refused binding
  integer s_disp_cycle[0:MAX_SEQ-1];
  integer s_bind_cycle[0:MAX_SEQ-1];
  integer s_issue_cycle[0:MAX_SEQ-1];
  integer s_reissue_cycle[0:MAX_SEQ-1];
  integer s_cpl_cycle[0:MAX_SEQ-1];
  integer s_ret_cycle[0:MAX_SEQ-1];
  integer s_commit[0:MAX_SEQ-1];
  integer s_src_ver[0:MAX_SEQ-1][0:8];
  integer s_src_cnt[0:MAX_SEQ-1];
  integer s_dst_ver[0:MAX_SEQ-1][0:3];
  integer s_scratch[0:MAX_SEQ-1];  // scratch pages charged
  integer seq_count;

  // window reference
  integer tag_seq[0:SLOTS-1];
  integer bind_fifo[0:63];
  integer bind_head;
  integer bind_tail;
  // Binding results come back in transfer order, some cycles after the transfer.
  integer result_fifo[0:63];
  integer result_due[0:63];
  integer result_head;
  integer result_tail;
  integer result_seq;  // result driven in this cycle

  // per context
  integer q_seq[0:CTXS-1][0:QUEUE-1];
  integer q_head[0:CTXS-1];
  integer q_tail[0:CTXS-1];
  integer c_phase[0:CTXS-1];
  integer c_ended[0:CTXS-1];  // JOB_END dispatched
  integer c_jend[0:CTXS-1];
  integer c_killing[0:CTXS-1];
  integer c_dead[0:CTXS-1];  // killed, waiting for its release
  integer c_kill_queued[0:CTXS-1];
  integer c_release_at[0:CTXS-1];
  integer c_window[0:CTXS-1];
  integer c_peak[0:CTXS-1];
  integer c_used[0:CTXS-1];
  integer c_flt_expect[0:CTXS-1];  // bit per fault code
  integer c_flt_seen[0:CTXS-1];
  integer c_jobs_done[0:CTXS-1];
  integer c_kills[0:CTXS-1];
  integer c_last_code[0:CTXS-1];
  integer c_flt_count[0:CTXS-1];
  integer c_quota_cycle[0:CTXS-1];
  integer c_kill_cycle[0:CTXS-1];
  integer c_ack_cycle[0:CTXS-1];
  integer cur_map[0:CTXS-1][0:HANDLES-1];
  integer shadow[0:CTXS-1][0:HANDLES-1];
  integer last_commit[0:CTXS-1][0:HANDLES-1];
  integer dirty_writer[0:CTXS-1][0:HANDLES-1];

  // versions
  integer v_ctx[0:MAX_VER-1];
  integer v_pages[0:MAX_VER-1];
  integer v_ref[0:MAX_VER-1];
  integer v_state[0:MAX_VER-1];
  integer v_charged[0:MAX_VER-1];
  integer ver_count;

  // memory manager retire and release queues
  localparam RET_QUEUE = 256;
  localparam RELEASE_QUEUE = 1024;
  integer rt_seq[0:RET_QUEUE-1];
  integer rt_commit[0:RET_QUEUE-1];
  integer rt_at[0:RET_QUEUE-1];
  integer rt_head;
  integer rt_tail;
  integer rl_ver[0:RELEASE_QUEUE-1];
  integer rl_head;
  integer rl_tail;
  integer rl_next_at;
  integer rl_pending[0:CTXS-1];
  integer v_written[0:MAX_VER-1];
  integer rq_mark[0:RSV_OPEN-1];
  integer n_held_answers;

  // expander
  integer offer_seq;
  reg     kill_seen;  // kill_valid one edge earlier, as the scoreboard registers it
  reg     [CTX_W-1:0] kill_seen_ctx;
  integer n_disp_dropped;
  integer offer_ctx_next;

  // reservation answers
  integer rq_tag[0:RSV_OPEN-1];
  integer rq_due[0:RSV_OPEN-1];
  integer rq_fit[0:RSV_OPEN-1];  // -1 until decided
  integer rq_head;
  integer rq_tail;

  // units
  integer u_seq[0:PORTS-1][0:UNIT_DEPTH-1];
  integer u_due[0:PORTS-1][0:UNIT_DEPTH-1];
  integer u_count[0:PORTS-1];

  // reliability unit
  integer kill_queue[0:63];
  integer kill_queue_at[0:63];
  integer kq_head;
  integer kq_tail;
  integer kill_active;
  integer abort_at;

  // statistics
  integer n_dispatch;
  integer n_issue;
  integer n_reissue;
  integer n_twiddle;  // random ST_TWIDDLE completions
  integer n_retire;
  integer n_commit;
  integer n_faults;
  integer n_kills;
  integer n_nofit;
  integer n_triple;
  integer n_jend;
  integer max_issue_cycle;
  integer n_evt_retry;
  integer n_evt_clean;
  integer n_clean_expect;

  // =====================================================================
  // HELPERS
  // =====================================================================
  task automatic fail(input [8*96-1:0] what, input integer seq);
    begin
      errors = errors + 1;
      if (errors <= 20) $display("FAIL cycle %0d seq %0d: %0s", cycle, seq, what);
    end
  endtask

  function automatic integer port_of(input [7:0] op);
    begin
      case (op[7:4])
        4'd1: port_of = 0;
        4'd2: port_of = 1;
        4'd3: port_of = 2;
        4'd4: port_of = 3;
        4'd5: port_of = 4;
        4'd6: port_of = 5;
        default: port_of = -1;
      endcase
    end
  endfunction

  // Operand runs of each opcode, written from the operand table of the unit boundaries note.
  task automatic classify(input integer seq, input [7:0] op, input integer cnt, input integer dst,
                          input integer src0, input integer src1, input integer src2);
    integer run;
    begin
      run = cnt + 1;
      s_port[seq] = port_of(op);
      s_writes[seq] = 0;
      s_free[seq] = 0;
      s_barrier[seq] = 0;
      s_job_end[seq] = 0;
      s_rd_lo[seq][0] = src0;
      s_rd_lo[seq][1] = src1;
      s_rd_lo[seq][2] = src2;
      s_rd_n[seq][0] = 0;
      s_rd_n[seq][1] = 0;
      s_rd_n[seq][2] = 0;
      s_dst_lo[seq] = dst;
      s_dst_n[seq] = 0;
      s_scratch[seq] = 0;
      case (op)
        `LMF_OP_ADD, `LMF_OP_SUB, `LMF_OP_MUL: begin
          s_rd_n[seq][0] = run;
          s_rd_n[seq][1] = run;
          s_dst_n[seq]   = run;
        end
        `LMF_OP_NEG, `LMF_OP_SMUL, `LMF_OP_COPY, `LMF_OP_SADD, `LMF_OP_AUTO_EVAL,
        `LMF_OP_AUTO_COEF, `LMF_OP_MONO, `LMF_OP_MONO_SUB, `LMF_OP_RDIV: begin
          s_rd_n[seq][0] = run;
          s_dst_n[seq]   = run;
        end
        `LMF_OP_MAC: begin
          s_rd_n[seq][0] = run;
          s_rd_n[seq][1] = run;
          s_rd_n[seq][2] = run;
          s_dst_n[seq]   = run;
        end
        `LMF_OP_BCONV: begin
          s_rd_n[seq][0] = 1;
          s_rd_n[seq][2] = 1;
          s_dst_n[seq]   = 1;
        end
        `LMF_OP_NTT_FWD, `LMF_OP_NTT_INV: begin
          s_rd_n[seq][0] = run;
          s_dst_n[seq]   = run;
          s_scratch[seq] = run;
        end
        `LMF_OP_EXTRACT: begin
          s_rd_n[seq][0] = 1;
          s_dst_n[seq]   = 1;
        end
        `LMF_OP_DECOMP, `LMF_OP_QREM: begin
          s_rd_n[seq][0] = 1;
          s_dst_n[seq]   = run;
        end
        `LMF_OP_LOAD, `LMF_OP_KEY_LOAD: s_dst_n[seq] = run;
        `LMF_OP_STORE: s_rd_n[seq][0] = run;
        `LMF_OP_FREE: begin
          s_dst_n[seq] = run;
          s_free[seq]  = 1;
        end
        `LMF_OP_FENCE: s_barrier[seq] = 1;
        `LMF_OP_JOB_END: begin
          s_barrier[seq] = 1;
          s_job_end[seq] = 1;
        end
        default: ;
      endcase
      s_writes[seq] = (s_dst_n[seq] != 0) ? 1 : 0;
      s_alloc[seq]  = (s_writes[seq] && !s_free[seq]) ? 1 : 0;
    end
  endtask

  function automatic [UOP_W-1:0] make_uop(input integer ctx, input [7:0] op, input integer cnt,
                                          input integer logn, input integer dst, input integer src0,
                                          input integer src1, input integer src2);
    reg [UOP_W-1:0] u;
    integer w;
    begin
      for (w = 0; w < UOP_W; w = w + 32) u[w+:32] = $urandom;
      `LMF_UOP_CTX(u) = ctx[CTX_W-1:0];
      `LMF_UOP_OP(u) = op;
      `LMF_UOP_CNT(u) = cnt[2:0];
      `LMF_UOP_LOGN(u) = logn[4:0];
      `LMF_UOP_DST(u) = dst[7:0];
      `LMF_UOP_SRC0(u) = src0[7:0];
      `LMF_UOP_SRC1(u) = src1[7:0];
      `LMF_UOP_SRC2(u) = src2[7:0];
      make_uop = u;
    end
  endfunction

  // Appends one micro-operation to a context program and returns its sequence number.
  task automatic add_op(input integer ctx, input [7:0] op, input integer cnt, input integer logn,
                        input integer dst, input integer src0, input integer src1,
                        input integer src2, output integer seq);
    begin
      seq = seq_count;
      seq_count = seq_count + 1;
      s_kind[seq] = K_OP;
      s_ctx[seq] = ctx;
      s_peak[seq] = 0;
      s_op[seq] = op;
      s_cnt[seq] = cnt;
      s_logn[seq] = logn;
      s_dst_lo[seq] = dst;
      s_rd_lo[seq][0] = src0;
      s_rd_lo[seq][1] = src1;
      s_rd_lo[seq][2] = src2;
      s_prepared[seq] = 0;
      s_state[seq] = S_QUEUED;
      s_tag[seq] = -1;
      s_launches[seq] = 0;
      s_residues[seq] = 0;
      s_reissue_due[seq] = 0;
      s_running[seq] = 0;
      s_expect[seq] = -1;
      s_rsv_open[seq] = 0;
      s_rsv_asks[seq] = 0;
      s_lat[seq][0] = 0;
      s_lat[seq][1] = 0;
      s_force[seq][0] = -1;
      s_force[seq][1] = -1;
      s_bind_param[seq] = 0;
      s_disp_cycle[seq] = -1;
      s_bind_cycle[seq] = -1;
      s_issue_cycle[seq] = -1;
      s_reissue_cycle[seq] = -1;
      s_cpl_cycle[seq] = -1;
      s_ret_cycle[seq] = -1;
      s_commit[seq] = -1;
      s_src_cnt[seq] = 0;
      q_seq[ctx][q_tail[ctx]] = seq;
      q_tail[ctx] = q_tail[ctx] + 1;
    end
  endtask

  // Builds the micro-operation and its operand runs. It is called once per entry, when the entry is
  // first offered or generated, to keep the many calls of add_op small.
  task automatic prepare(input integer seq);
    integer c;
    begin
      if (!s_prepared[seq]) begin
        c = s_ctx[seq];
        s_uop[seq] = make_uop(
            c,
            s_op[seq][7:0],
            s_cnt[seq],
            s_logn[seq],
            s_dst_lo[seq],
            s_rd_lo[seq][0],
            s_rd_lo[seq][1],
            s_rd_lo[seq][2]
        );
        classify(seq, s_op[seq][7:0], s_cnt[seq], s_dst_lo[seq], s_rd_lo[seq][0], s_rd_lo[seq][1],
                 s_rd_lo[seq][2]);
        s_pages[seq] = 1 << (s_logn[seq] - 10);
        s_reserved[seq] = s_alloc[seq] ? 0 : 1;
        s_prepared[seq] = 1;
      end
    end
  endtask

  task automatic add_begin(input integer ctx, input integer peak, output integer seq);
    begin
      seq = seq_count;
      seq_count = seq_count + 1;
      s_kind[seq] = K_BEGIN;
      s_ctx[seq] = ctx;
      s_peak[seq] = peak;
      s_state[seq] = S_QUEUED;
      q_seq[ctx][q_tail[ctx]] = seq;
      q_tail[ctx] = q_tail[ctx] + 1;
    end
  endtask

  function automatic integer runs_overlap(input integer a_lo, input integer a_n, input integer b_lo,
                                          input integer b_n);
    begin
      runs_overlap = (a_n > 0) && (b_n > 0) && (a_lo < b_lo + b_n) && (b_lo < a_lo + a_n);
    end
  endfunction

  // Program-order hazard of a younger entry on an older one of the same context.
  function automatic integer hazard(input integer older_seq, input integer seq);
    integer k;
    begin
      hazard = 0;
      if (s_barrier[older_seq] || s_barrier[seq]) hazard = 1;
      if (s_writes[older_seq]) begin
        for (k = 0; k < operand_count; k = k + 1) begin
          if (runs_overlap(
                  s_rd_lo[seq][k], s_rd_n[seq][k], s_dst_lo[older_seq], s_dst_n[older_seq]
              ))
            hazard = 1;
        end
        if (s_writes[seq] && runs_overlap(
                s_dst_lo[seq], s_dst_n[seq], s_dst_lo[older_seq], s_dst_n[older_seq]
            ))
          hazard = 1;
      end
    end
  endfunction

  function automatic integer code_bit(input integer code);
    begin
      code_bit = 1 << code;
    end
  endfunction

  function automatic integer fault_code(input integer port, input integer status);
    begin
      case (status)
        `LMF_ST_RESIDUE: fault_code = `LMF_FAULT_RESIDUE;
        `LMF_ST_UNCORR: fault_code = `LMF_FAULT_UNCORR;
        `LMF_ST_ADDR: fault_code = `LMF_FAULT_ADDR;
        `LMF_ST_TWIDDLE: fault_code = `LMF_FAULT_TWIDDLE;
        `LMF_ST_BUSERR:
        fault_code = (port == 5) ? `LMF_FAULT_KEY_BUS :
            (port == 1) ? `LMF_FAULT_TWIDDLE : `LMF_FAULT_DATA_BUS;
        default: fault_code = `LMF_FAULT_ABORT;
      endcase
    end
  endfunction

  function automatic integer killing_now(input integer ctx);
    begin
      killing_now = kill_valid && (kill_ctx == ctx[CTX_W-1:0]);
    end
  endfunction

  // =====================================================================
  // MEMORY MANAGER MODEL
  // =====================================================================
  // A version's pages are credited when its last reference drops, or later by the release engine
  // when release_period is set.
  task automatic deref(input integer v, input integer seq);
    begin
      if (v_ref[v] <= 0) fail("reference count underflow", seq);
      v_ref[v] = v_ref[v] - 1;
      if ((v_ref[v] == 0) && (v_state[v] != V_DEAD)) begin
        if (v_charged[v] && (release_period == 0)) begin
          c_used[v_ctx[v]] = c_used[v_ctx[v]] - v_pages[v];
        end else if (v_charged[v]) begin
          rl_ver[rl_tail%RELEASE_QUEUE] = v;
          rl_tail = rl_tail + 1;
          rl_pending[v_ctx[v]] = rl_pending[v_ctx[v]] + 1;
        end
        v_state[v] = V_DEAD;
      end
    end
  endtask

  task automatic mmu_bind(input integer seq, output integer err);
    integer k;
    integer h;
    integer c;
    integer v;
    begin
      c   = s_ctx[seq];
      err = s_bind_param[seq] ? `LMF_FAULT_PARAM : 0;
      for (k = 0; k < operand_count; k = k + 1) begin
        for (h = s_rd_lo[seq][k]; h < s_rd_lo[seq][k] + s_rd_n[seq][k]; h = h + 1) begin
          if (shadow[c][h] == 0) err = `LMF_FAULT_UNMAPPED;
        end
      end
      if (!err) begin
        s_src_cnt[seq] = 0;
        for (k = 0; k < operand_count; k = k + 1) begin
          for (h = s_rd_lo[seq][k]; h < s_rd_lo[seq][k] + s_rd_n[seq][k]; h = h + 1) begin
            v = shadow[c][h];
            v_ref[v] = v_ref[v] + 1;
            s_src_ver[seq][s_src_cnt[seq]] = v;
            s_src_cnt[seq] = s_src_cnt[seq] + 1;
          end
        end
        for (h = 0; h < s_dst_n[seq]; h = h + 1) begin
          if (s_alloc[seq]) begin
            v = ver_count;
            ver_count = ver_count + 1;
            v_ctx[v] = c;
            v_pages[v] = s_pages[seq];
            v_ref[v] = 1;
            v_state[v] = V_WRITING;
            v_charged[v] = 0;
            v_written[v] = 0;
            s_dst_ver[seq][h] = v;
            shadow[c][s_dst_lo[seq]+h] = v;
          end else begin
            shadow[c][s_dst_lo[seq]+h] = 0;
          end
        end
      end
    end
  endtask

  task automatic mmu_retire(input integer seq, input integer commit);
    integer k;
    integer h;
    integer c;
    integer old;
    begin
      c = s_ctx[seq];
      for (k = 0; k < s_src_cnt[seq]; k = k + 1) deref(s_src_ver[seq][k], seq);
      if (s_reserved[seq] && s_alloc[seq]) c_used[c] = c_used[c] - s_scratch[seq] * s_pages[seq];
      for (h = 0; h < s_dst_n[seq]; h = h + 1) begin
        if (s_alloc[seq]) begin
          if (commit) begin
            old = cur_map[c][s_dst_lo[seq]+h];
            cur_map[c][s_dst_lo[seq]+h] = s_dst_ver[seq][h];
            v_state[s_dst_ver[seq][h]] = V_LIVE;
            if (old != 0) deref(old, seq);
          end else begin
            deref(s_dst_ver[seq][h], seq);
          end
        end else if (s_free[seq] && commit) begin
          old = cur_map[c][s_dst_lo[seq]+h];
          cur_map[c][s_dst_lo[seq]+h] = 0;
          if (old != 0) deref(old, seq);
          else fail("FREE of an unmapped handle", seq);
        end
      end
    end
  endtask

  task automatic mmu_answer(input integer seq, output integer fit);
    integer charge;
    integer c;
    integer h;
    begin
      c = s_ctx[seq];
      charge = (s_dst_n[seq] + s_scratch[seq]) * s_pages[seq];
      fit = (c_used[c] + charge <= c_peak[c]);
      if (fit) begin
        c_used[c] = c_used[c] + charge;
        for (h = 0; h < s_dst_n[seq]; h = h + 1) v_charged[s_dst_ver[seq][h]] = 1;
      end
    end
  endtask

  // Unmaps every handle of a context at the end of a job or kill.
  task automatic mmu_unmap(input integer c);
    integer h;
    begin
      for (h = 0; h < handle_count; h = h + 1) begin
        if (cur_map[c][h] != 0) deref(cur_map[c][h], -1);
        cur_map[c][h] = 0;
        shadow[c][h] = 0;
        last_commit[c][h] = -1;
        dirty_writer[c][h] = -1;
      end
    end
  endtask

  // Checks, once the release engine is done with a context, that nothing of it leaked.
  task automatic mmu_release_check(input integer c);
    integer v;
    begin
      for (v = 1; v < ver_count; v = v + 1) begin
        if ((v_ctx[v] == c) && (v_state[v] != V_DEAD)) begin
          fail("version left after the context was released", v);
          v_state[v] = V_DEAD;
        end
      end
      if (c_used[c] != 0) begin
        fail("pages left charged after the release", c);
        c_used[c] = 0;
      end
    end
  endtask

  // =====================================================================
  // RESET OF THE MODELS
  // =====================================================================
  task automatic reset_models;
    integer c;
    integer h;
    integer p;
    integer k;
    begin
      for (k = 0; k < slot_count; k = k + 1) tag_seq[k] = -1;
      for (c = 0; c < ctx_count; c = c + 1) begin
        q_head[c] = 0;
        q_tail[c] = 0;
        c_phase[c] = C_IDLE;
        c_ended[c] = 0;
        c_jend[c] = 0;
        c_killing[c] = 0;
        c_dead[c] = 0;
        c_kill_queued[c] = 0;
        c_release_at[c] = 0;
        c_window[c] = 0;
        c_peak[c] = 0;
        c_used[c] = 0;
        c_flt_expect[c] = 0;
        c_flt_seen[c] = 0;
        quota_allowed[c] = 0;
        c_jobs_done[c] = 0;
        c_kills[c] = 0;
        c_last_code[c] = 0;
        c_flt_count[c] = 0;
        c_quota_cycle[c] = -1;
        c_kill_cycle[c] = -1;
        c_ack_cycle[c] = -1;
        rl_pending[c] = 0;
        kill_at[c] = -1;
        for (h = 0; h < handle_count; h = h + 1) begin
          cur_map[c][h] = 0;
          shadow[c][h] = 0;
          last_commit[c][h] = -1;
          dirty_writer[c][h] = -1;
        end
      end
      for (k = 0; k < seq_count; k = k + 1) begin
        if ((s_state[k] != S_RETIRED) && (s_state[k] != S_FAILED)) s_state[k] = S_DROPPED;
      end
      for (p = 0; p < port_count; p = p + 1) begin
        u_count[p] = 0;
      end
      ver_count = 1;
      bind_head = 0;
      bind_tail = 0;
      result_head = 0;
      result_tail = 0;
      result_seq = -1;
      rq_head = 0;
      rq_tail = 0;
      rt_head = 0;
      rt_tail = 0;
      rl_head = 0;
      rl_tail = 0;
      rl_next_at = 0;
      n_held_answers = 0;
      kq_head = 0;
      kq_tail = 0;
      kill_active = 0;
      abort_at = 0;
      offer_seq = -1;
      offer_ctx_next = 0;
      kill_seen = 1'b0;
      kill_seen_ctx = {CTX_W{1'b0}};
      disp_valid = 1'b0;
      disp_uop = {UOP_W{1'b0}};
      iss_ready = {PORTS{1'b0}};
      cpl_valid = {PORTS{1'b0}};
      cpl_tag = {(PORTS * TAG_W) {1'b0}};
      cpl_status = {(PORTS * 3) {1'b0}};
      bind_ready = 1'b0;
      bound_valid = 1'b0;
      bound_tag = {TAG_W{1'b0}};
      bind_err = 1'b0;
      bind_err_code = {`LMF_FAULT_W{1'b0}};
      rsv_req_ready = 1'b0;
      rsv_rsp_valid = 1'b0;
      rsv_rsp_fit = 1'b0;
      kill_valid = 1'b0;
      kill_ctx = {CTX_W{1'b0}};
      n_reissue = 0;
      n_evt_retry = 0;
      n_evt_clean = 0;
      n_clean_expect = 0;
    end
  endtask

  initial begin
    slot_count = SLOTS;
    ctx_count = CTXS;
    port_count = PORTS;
    handle_count = HANDLES;
    operand_count = 3;
    errors = 0;
    cycle = 0;
    seq_count = 0;
    rate_residue = 0;
    rate_fault = 0;
    rate_abort = 0;
    max_latency = 12;
    ready_pct = 80;
    disp_pct = 80;
    exact_timing = 0;
    abort_latency = 1;
    kill_delay = 0;
    ret_delay = 0;
    release_period = 0;
    n_dispatch = 0;
    n_disp_dropped = 0;
    n_issue = 0;
    n_reissue = 0;
    n_twiddle = 0;
    n_retire = 0;
    n_commit = 0;
    n_faults = 0;
    n_kills = 0;
    n_nofit = 0;
    n_triple = 0;
    n_jend = 0;
    max_issue_cycle = 0;
    n_evt_retry = 0;
    n_evt_clean = 0;
    n_clean_expect = 0;
    begin : init_units
      integer p;
      for (p = 0; p < port_count; p = p + 1) begin
        unit_hold[p]  = 0;
        unit_depth[p] = (p == 1) ? 2 : 1;
      end
    end
    reset_models;
  end

  // =====================================================================
  // REFERENCE CHECKS AT THE CLOCK EDGE
  // =====================================================================
  task automatic on_dispatch;
    integer seq;
    integer c;
    integer t;
    begin
      seq = offer_seq;
      c   = s_ctx[seq];
      if (disp_uop !== s_uop[seq]) fail("dispatch payload changed", seq);
      if (kill_seen && (kill_seen_ctx == c[CTX_W-1:0])) begin
        // taken and dropped under the registered kill, with no slot and no binding
        s_state[seq] = S_DROPPED;
        n_disp_dropped = n_disp_dropped + 1;
        offer_seq = -1;
      end else begin
        // a slot whose retire pulse is out in this cycle was freed one edge earlier
        t = c_window[c];
        if (ret_valid && (tag_seq[ret_tag] >= 0) && (s_ctx[tag_seq[ret_tag]] == c)) t = t - 1;
        if (t >= CREDIT) fail("dispatch beyond the context credit", seq);
        c_window[c] = c_window[c] + 1;
        s_state[seq] = S_DISPATCHED;
        s_disp_cycle[seq] = cycle;
        bind_fifo[bind_tail%64] = seq;
        bind_tail = bind_tail + 1;
        n_dispatch = n_dispatch + 1;
        offer_seq = -1;
        if (s_job_end[seq]) c_ended[c] = 1;
      end
    end
  endtask

  task automatic on_bind;
    integer seq;
    integer err;
    begin
      if (bind_head == bind_tail) begin
        fail("binding with nothing dispatched", -1);
      end else begin
        seq = bind_fifo[bind_head%64];
        bind_head = bind_head + 1;
        if (bind_uop !== s_uop[seq]) fail("binding payload is not the next dispatched entry", seq);
        if (tag_seq[bind_tag] != -1) fail("binding names a slot still in use", seq);
        tag_seq[bind_tag] = seq;
        s_tag[seq] = bind_tag;
        s_bind_cycle[seq] = cycle;
        mmu_bind(seq, err);
        s_bind_code[seq] = err;
        result_fifo[result_tail%64] = seq;
        result_due[result_tail%64] = cycle + 1 + (exact_timing ? 0 : ($urandom % 6));
        result_tail = result_tail + 1;
      end
    end
  endtask

  // The entry of a failed binding leaves the window with no retire pulse.
  task automatic on_bind_error(input integer seq);
    integer c;
    begin
      c = s_ctx[seq];
      s_state[seq] = S_FAILED;
      tag_seq[s_tag[seq]] = -1;
      c_window[c] = c_window[c] - 1;
      c_flt_expect[c] = c_flt_expect[c] | code_bit(s_bind_code[seq]);
    end
  endtask

  task automatic on_rsv_request;
    integer seq;
    integer t;
    integer o;
    begin
      seq = tag_seq[rsv_req_tag];
      if (seq < 0) begin
        fail("reservation request for an empty slot", -1);
      end else begin
        if (!s_alloc[seq]) fail("reservation request for an entry that allocates nothing", seq);
        if (s_reserved[seq] || s_rsv_open[seq]) fail("second reservation request", seq);
        if (s_state[seq] != S_BOUND) fail("reservation request before the binding", seq);
        // writers of a context are granted pages in program order
        for (t = 0; t < slot_count; t = t + 1) begin
          o = tag_seq[t];
          if ((o >= 0) && (o < seq) && (s_ctx[o] == s_ctx[seq]) && s_alloc[o] && !s_reserved[o])
            fail("reservation asked ahead of an older writer", seq);
        end
        s_rsv_open[seq] = 1;
        s_rsv_asks[seq] = s_rsv_asks[seq] + 1;
        rq_tag[rq_tail%RSV_OPEN] = seq;
        rq_due[rq_tail%RSV_OPEN] = cycle + 1 + (exact_timing ? 0 : ($urandom % 5));
        rq_fit[rq_tail%RSV_OPEN] = -1;
        rq_mark[rq_tail%RSV_OPEN] = rt_tail;
        // The answer may reflect only the retires seen before the request, so half of the
        // requests are decided at once.
        if (!exact_timing && (ret_delay == 0) && (release_period == 0) && ($urandom % 2)) begin
          mmu_answer(seq, o);
          rq_fit[rq_tail%RSV_OPEN] = o;
        end
        rq_tail = rq_tail + 1;
      end
    end
  endtask

  task automatic on_issue(input integer port);
    integer seq;
    integer c;
    integer t;
    integer o;
    integer k;
    integer h;
    integer v;
    begin
      seq = tag_seq[iss_tag[port*TAG_W+:TAG_W]];
      if (seq < 0) begin
        fail("issue of an empty slot", -1);
      end else begin
        c = s_ctx[seq];
        if (iss_uop[port*UOP_W+:UOP_W] !== s_uop[seq]) fail("issue payload differs", seq);
        if (s_port[seq] != port) fail("issue to the wrong unit", seq);
        if (iss_retry[port]) begin
          if (!s_reissue_due[seq]) fail("reissue of an entry that did not fail once", seq);
          s_reissue_due[seq] = 0;
          s_reissue_cycle[seq] = cycle;
          n_reissue = n_reissue + 1;
        end else begin
          if (s_launches[seq] != 0) fail("second issue without iss_retry", seq);
          s_issue_cycle[seq] = cycle;
        end
        if (s_state[seq] != S_BOUND) fail("issue of an entry not bound", seq);
        if (s_running[seq]) fail("issue of a running entry", seq);
        if (!s_reserved[seq]) fail("writer issued without its reservation", seq);

        // every older hazard of the context has retired, sources cleanly
        for (t = 0; t < slot_count; t = t + 1) begin
          o = tag_seq[t];
          if ((o >= 0) && (o < seq) && (s_ctx[o] == c) && hazard(o, seq))
            fail("issued ahead of an older hazard", seq);
        end
        for (k = bind_head; k < bind_tail; k = k + 1) begin
          o = bind_fifo[k%64];
          if ((o < seq) && (s_ctx[o] == c)) fail("issued ahead of an unbound older entry", seq);
        end
        for (k = result_head; k < result_tail; k = k + 1) begin
          o = result_fifo[k%64];
          if ((o < seq) && (s_ctx[o] == c)) fail("issued ahead of an older binding result", seq);
        end
        for (k = 0; k < operand_count; k = k + 1) begin
          for (h = s_rd_lo[seq][k]; h < s_rd_lo[seq][k] + s_rd_n[seq][k]; h = h + 1) begin
            if ((dirty_writer[c][h] >= 0) && (dirty_writer[c][h] < seq))
              fail("source read after its producer retired without commit", seq);
          end
        end

        // sources committed and held, destinations still being written
        for (k = 0; k < s_src_cnt[seq]; k = k + 1) begin
          v = s_src_ver[seq][k];
          if (!v_written[v]) fail("source version not committed at issue", seq);
          if (v_ref[v] <= 0) fail("source version not held at issue", seq);
        end
        if (s_alloc[seq]) begin
          for (h = 0; h < s_dst_n[seq]; h = h + 1) begin
            if (v_state[s_dst_ver[seq][h]] != V_WRITING)
              fail("destination version not in flight at issue", seq);
          end
        end

        s_launches[seq] = s_launches[seq] + 1;
        s_running[seq] = 1;
        n_issue = n_issue + 1;
        u_seq[port][u_count[port]] = seq;
        k = s_lat[seq][s_launches[seq]-1];
        if (k == 0) k = 1 + ($urandom % max_latency);
        u_due[port][u_count[port]] = cycle + k;
        u_count[port] = u_count[port] + 1;
      end
    end
  endtask

  task automatic on_completion(input integer port, input integer status);
    integer seq;
    integer c;
    integer k;
    begin
      seq = u_seq[port][0];
      c   = s_ctx[seq];
      for (k = 1; k < u_count[port]; k = k + 1) begin
        u_seq[port][k-1] = u_seq[port][k];
        u_due[port][k-1] = u_due[port][k];
      end
      u_count[port] = u_count[port] - 1;
      s_running[seq] = 0;
      s_cpl_cycle[seq] = cycle;

      // sources must still be held, also on a reissue
      for (k = 0; k < s_src_cnt[seq]; k = k + 1) begin
        if (v_ref[s_src_ver[seq][k]] <= 0) fail("source version released while read", seq);
      end

      if (killing_now(c)) begin
        s_expect[seq] = 0;
      end else if (status == `LMF_ST_CLEAN) begin
        s_expect[seq]  = 1;
        n_clean_expect = n_clean_expect + 1;
      end else if (((status == `LMF_ST_RESIDUE) || (status == `LMF_ST_TWIDDLE))
                   && (s_residues[seq] == 0)) begin
        s_residues[seq] = 1;
        s_reissue_due[seq] = 1;
      end else begin
        s_expect[seq]   = 0;
        c_flt_expect[c] = c_flt_expect[c] | code_bit(fault_code(port, status));
      end
    end
  endtask

  task automatic on_retire;
    integer seq;
    integer c;
    integer t;
    integer o;
    integer h;
    integer commit;
    begin
      seq = tag_seq[ret_tag];
      commit = ret_commit;
      if (seq < 0) begin
        fail("retire of an empty slot", -1);
      end else begin
        c = s_ctx[seq];
        if (s_running[seq]) fail("retire of an entry still at its unit", seq);
        if (s_port[seq] >= 0) begin
          if (s_expect[seq] >= 0) begin
            if (commit != s_expect[seq]) fail("retire commit differs from the completion", seq);
          end else if (commit || !killing_now(c)) begin
            fail("retire of an unfinished entry outside a kill", seq);
          end
        end else if (!commit && !killing_now(c) && !c_dead[c]) begin
          fail("control entry retired without commit outside a kill", seq);
        end

        // control entries retire in program order
        if (commit && (s_port[seq] < 0)) begin
          for (t = 0; t < slot_count; t = t + 1) begin
            o = tag_seq[t];
            if ((o >= 0) && (o < seq) && (s_ctx[o] == c) && hazard(o, seq))
              fail("control entry retired ahead of an older hazard", seq);
          end
        end

        // writers of a handle commit in program order
        for (h = s_dst_lo[seq]; h < s_dst_lo[seq] + s_dst_n[seq]; h = h + 1) begin
          if (commit) begin
            if (last_commit[c][h] > seq) fail("writers of a handle committed out of order", seq);
            last_commit[c][h] = seq;
          end else if (s_alloc[seq] && (dirty_writer[c][h] < seq)) begin
            dirty_writer[c][h] = seq;
          end
        end

        if (jend_valid != (commit && s_job_end[seq])) fail("jend_valid does not match", seq);
        if (jend_valid && (jend_ctx != c)) fail("jend_ctx differs", seq);
        if (jend_valid) begin
          c_jend[c] = 1;
          n_jend = n_jend + 1;
        end
        if (evt_retire_clean) n_evt_clean = n_evt_clean + 1;

        if (commit && s_alloc[seq]) begin
          for (h = 0; h < s_dst_n[seq]; h = h + 1) v_written[s_dst_ver[seq][h]] = 1;
        end
        rt_seq[rt_tail%RET_QUEUE] = seq;
        rt_commit[rt_tail%RET_QUEUE] = commit;
        rt_at[rt_tail%RET_QUEUE] = cycle + ret_delay;
        rt_tail = rt_tail + 1;
        s_state[seq] = S_RETIRED;
        s_ret_cycle[seq] = cycle;
        s_commit[seq] = commit;
        tag_seq[ret_tag] = -1;
        c_window[c] = c_window[c] - 1;
        n_retire = n_retire + 1;
        if (commit) n_commit = n_commit + 1;
      end
    end
  endtask

  task automatic queue_kill(input integer c);
    begin
      if (!c_killing[c] && !c_kill_queued[c] && !c_dead[c]) begin
        kill_queue[kq_tail%64] = c;
        kill_queue_at[kq_tail%64] = cycle + kill_delay;
        kq_tail = kq_tail + 1;
        c_kill_queued[c] = 1;
      end
    end
  endtask

  task automatic on_fault;
    integer c;
    begin
      c = flt_ctx;
      n_faults = n_faults + 1;
      c_last_code[c] = flt_code;
      c_flt_count[c] = c_flt_count[c] + 1;
      if (flt_code == `LMF_FAULT_QUOTA) c_quota_cycle[c] = cycle;
      if ((flt_code == `LMF_FAULT_QUOTA) && quota_allowed[c]) begin
        c_flt_seen[c] = 1;
      end else if ((c_flt_expect[c] & code_bit(flt_code)) == 0) begin
        fail("unexpected fault report", c * 256 + flt_code);
      end else begin
        c_flt_seen[c] = 1;
      end
      queue_kill(c);
    end
  endtask

  task automatic on_kill_ack;
    integer c;
    integer t;
    integer p;
    integer k;
    begin
      c = kill_ctx;
      for (t = 0; t < slot_count; t = t + 1) begin
        if ((tag_seq[t] >= 0) && (s_ctx[tag_seq[t]] == c)) fail("kill_ack with an entry left", c);
      end
      for (k = bind_head; k < bind_tail; k = k + 1) begin
        if (s_ctx[bind_fifo[k%64]] == c) fail("kill_ack with a binding left", c);
      end
      for (k = result_head; k < result_tail; k = k + 1) begin
        if (s_ctx[result_fifo[k%64]] == c) fail("kill_ack with a binding result due", c);
      end
      for (p = 0; p < port_count; p = p + 1) begin
        for (k = 0; k < u_count[p]; k = k + 1) begin
          if (s_ctx[u_seq[p][k]] == c) fail("kill_ack with an operation at a unit", c);
        end
      end
      if ((c_flt_expect[c] != 0) && !c_flt_seen[c]) fail("fault never reported before kill_ack", c);
      if (!sb_ctx_empty[c]) fail("kill_ack while sb_ctx_empty is low", c);
    end
  endtask

  // =====================================================================
  // POSITIVE EDGE: SAMPLE AND CHECK
  // =====================================================================
  integer p_port;
  integer p_issues;
  integer p_fit;
  integer p_seq;

  always @(posedge clk) begin
    cycle = cycle + 1;
    if (!rst_n) begin
      if (disp_ready) fail("disp_ready during reset", -1);
      if (kill_ack) fail("kill_ack during reset", -1);
      kill_seen = 1'b0;
    end else begin
      // Occupancy outputs are compared with the window before this edge. The scoreboard frees a
      // slot one cycle ahead of its retire pulse.
      for (p_port = 0; p_port < ctx_count; p_port = p_port + 1) begin
        p_seq = c_window[p_port];
        if (ret_valid && (tag_seq[ret_tag] >= 0) && (s_ctx[tag_seq[ret_tag]] == p_port))
          p_seq = p_seq - 1;
        if (sb_ctx_credit[p_port] != (p_seq < CREDIT)) fail("sb_ctx_credit differs", p_port);
        if (sb_ctx_empty[p_port] != (p_seq == 0)) fail("sb_ctx_empty differs", p_port);
      end

      // dispatch and binding
      if (disp_valid && disp_ready) on_dispatch;
      if (result_seq >= 0) begin
        if (s_bind_code[result_seq] != 0) on_bind_error(result_seq);
        else s_state[result_seq] = S_BOUND;
        result_seq = -1;
      end
      if (bind_valid && bind_ready) on_bind;

      // reservations
      if (rsv_rsp_valid) begin
        p_seq = rq_tag[rq_head%RSV_OPEN];
        rq_head = rq_head + 1;
        s_rsv_open[p_seq] = 0;
        if (rsv_rsp_fit) s_reserved[p_seq] = 1;
        else n_nofit = n_nofit + 1;
      end
      if (rsv_req_valid && rsv_req_ready) on_rsv_request;

      // issues
      p_issues = 0;
      for (p_port = 0; p_port < port_count; p_port = p_port + 1) begin
        if (iss_valid[p_port] && iss_ready[p_port]) begin
          on_issue(p_port);
          p_issues = p_issues + 1;
        end
      end
      if (p_issues == 3) n_triple = n_triple + 1;
      if (p_issues > max_issue_cycle) max_issue_cycle = p_issues;
      if (evt_retry) n_evt_retry = n_evt_retry + 1;

      // completions
      for (p_port = 0; p_port < port_count; p_port = p_port + 1) begin
        if (cpl_valid[p_port]) on_completion(p_port, cpl_status[p_port*3+:3]);
      end

      // retire, faults, kill
      if (jend_valid && !ret_valid) fail("jend_valid without a retire", -1);
      if (ret_valid) on_retire;
      if (flt_valid) on_fault;
      if (kill_valid && kill_ack) on_kill_ack;
      if (kill_valid && kill_ack) begin
        begin : kill_done
          integer p;
          integer k;
          integer busy;
          busy = 0;
          for (p = 0; p < port_count; p = p + 1) begin
            for (k = 0; k < u_count[p]; k = k + 1) if (s_ctx[u_seq[p][k]] == kill_ctx) busy = 1;
          end
          if (!busy && (offer_seq < 0 || s_ctx[offer_seq] != kill_ctx)) begin
            c_ack_cycle[kill_ctx] = cycle;
            c_killing[kill_ctx] = 0;
            c_dead[kill_ctx] = 1;
            c_flt_expect[kill_ctx] = 0;
            c_flt_seen[kill_ctx] = 0;
            kill_active = 0;
            c_release_at[kill_ctx] = cycle + 2;
          end
        end
      end
      kill_seen = kill_valid;
      kill_seen_ctx = kill_ctx;

    end
  end

  // =====================================================================
  // NEGATIVE EDGE: DRIVE THE MODELS
  // =====================================================================
  integer n_port;
  integer n_k;
  integer n_seq;
  integer n_status;
  integer n_c;
  integer n_fit;

  // Takes the job at the head of a context queue when the context is idle.
  task automatic admit(input integer c);
    integer seq;
    begin
      if ((c_phase[c] == C_IDLE) && (q_head[c] != q_tail[c])) begin
        seq = q_seq[c][q_head[c]];
        if (s_kind[seq] == K_BEGIN) begin
          q_head[c] = q_head[c] + 1;
          s_state[seq] = S_RETIRED;
          c_phase[c] = C_RUN;
          c_peak[c] = s_peak[seq];
          c_used[c] = 0;
          c_ended[c] = 0;
          c_jend[c] = 0;
          c_dead[c] = 0;
        end
      end
    end
  endtask

  // Drops the rest of the running job of a killed context.
  task automatic drop_job(input integer c);
    integer seq;
    integer stop;
    begin
      stop = 0;
      while (!stop && (q_head[c] != q_tail[c])) begin
        seq = q_seq[c][q_head[c]];
        if (s_kind[seq] == K_BEGIN) begin
          stop = 1;
        end else begin
          s_state[seq] = S_DROPPED;
          q_head[c] = q_head[c] + 1;
        end
      end
    end
  endtask

  task automatic drive_expander;
    integer step;
    integer c;
    integer seq;
    begin
      if (offer_seq < 0) begin
        disp_valid = 1'b0;
        for (step = 0; step < ctx_count; step = step + 1) begin
          c = (offer_ctx_next + step) % CTXS;
          if ((offer_seq < 0) && (c_phase[c] == C_RUN) && !c_ended[c] && !c_killing[c] &&
              !c_dead[c] && (q_head[c] != q_tail[c]) && sb_ctx_credit[c] &&
              (exact_timing || (($urandom % 100) < disp_pct))) begin
            seq = q_seq[c][q_head[c]];
            if (s_kind[seq] == K_OP) begin
              prepare(seq);
              q_head[c] = q_head[c] + 1;
              offer_seq = seq;
              s_state[seq] = S_OFFERED;
              offer_ctx_next = (c + 1) % CTXS;
            end
          end
        end
        if (offer_seq >= 0) begin
          disp_valid = 1'b1;
          disp_uop   = s_uop[offer_seq];
        end
      end
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      // retires applied in order after their delay, then the release engine
      while ((rt_head != rt_tail) && (cycle >= rt_at[rt_head%RET_QUEUE])) begin
        mmu_retire(rt_seq[rt_head%RET_QUEUE], rt_commit[rt_head%RET_QUEUE]);
        rt_head = rt_head + 1;
      end
      if ((rl_head != rl_tail) && (cycle >= rl_next_at)) begin
        n_k = rl_ver[rl_head%RELEASE_QUEUE];
        rl_head = rl_head + 1;
        c_used[v_ctx[n_k]] = c_used[v_ctx[n_k]] - v_pages[n_k];
        rl_pending[v_ctx[n_k]] = rl_pending[v_ctx[n_k]] - 1;
        rl_next_at = cycle + release_period;
      end

      // admission and release
      for (n_c = 0; n_c < ctx_count; n_c = n_c + 1) begin
        if ((c_phase[n_c] == C_RUN) && c_jend[n_c] && !c_killing[n_c] && !c_kill_queued[n_c]) begin
          c_phase[n_c] = C_RELEASE;
          c_release_at[n_c] = cycle + 2 + (exact_timing ? 0 : ($urandom % 6));
          c_jobs_done[n_c] = c_jobs_done[n_c] + 1;
        end
        if ((c_phase[n_c] == C_RUN) && c_dead[n_c] && !c_killing[n_c]) begin
          c_phase[n_c] = C_RELEASE;
          c_kills[n_c] = c_kills[n_c] + 1;
        end
        // The release waits for the memory manager to apply every retire sent before it, and the
        // context is idle once the release engine has credited its last version.
        if ((c_phase[n_c] == C_RELEASE) && (cycle >= c_release_at[n_c]) && (rt_head == rt_tail))
        begin
          mmu_unmap(n_c);
          c_phase[n_c] = C_DRAIN;
        end
        if ((c_phase[n_c] == C_DRAIN) && (rl_pending[n_c] == 0)) begin
          mmu_release_check(n_c);
          c_phase[n_c] = C_IDLE;
          c_dead[n_c]  = 0;
        end
        admit(n_c);
      end

      // host aborts and kills
      for (n_c = 0; n_c < ctx_count; n_c = n_c + 1) begin
        if (kill_at[n_c] == cycle) queue_kill(n_c);
      end
      if ((rate_abort > 0) && (($urandom % 100000) < rate_abort)) begin
        n_c = $urandom % CTXS;
        if ((c_phase[n_c] == C_RUN) && !c_jend[n_c]) queue_kill(n_c);
      end
      if (!kill_active && (kq_head != kq_tail) && (cycle >= kill_queue_at[kq_head%64])) begin
        n_c = kill_queue[kq_head%64];
        kq_head = kq_head + 1;
        c_kill_queued[n_c] = 0;
        kill_active = 1;
        c_killing[n_c] = 1;
        n_kills = n_kills + 1;
        kill_valid = 1'b1;
        kill_ctx = n_c[CTX_W-1:0];
        c_kill_cycle[n_c] = cycle;
        abort_at = cycle + abort_latency;
        drop_job(n_c);
      end
      if (!kill_active) kill_valid = 1'b0;

      // expander
      drive_expander;

      // memory manager ports
      bound_valid = 1'b0;
      bind_err = 1'b0;
      if ((result_head != result_tail) && (result_due[result_head%64] <= cycle)) begin
        result_seq = result_fifo[result_head%64];
        result_head = result_head + 1;
        bound_valid = 1'b1;
        bound_tag = s_tag[result_seq][TAG_W-1:0];
        bind_err = (s_bind_code[result_seq] != 0);
        bind_err_code = s_bind_code[result_seq][`LMF_FAULT_W-1:0];
      end
      bind_ready = exact_timing || (($urandom % 100) < ready_pct);
      rsv_req_ready = exact_timing || (($urandom % 100) < ready_pct);
      rsv_rsp_valid = 1'b0;
      rsv_rsp_fit = 1'b0;
      // An answer counts every retire sent before its request, and waits for the release engine
      // to credit the context's released versions.
      n_seq = rq_tag[rq_head%RSV_OPEN];
      if ((rq_head != rq_tail) && (cycle >= rq_due[rq_head%RSV_OPEN]) &&
          ((rt_head < rq_mark[rq_head%RSV_OPEN]) || (rl_pending[s_ctx[n_seq]] != 0)))
        n_held_answers = n_held_answers + 1;
      if ((rq_head != rq_tail) && (cycle >= rq_due[rq_head%RSV_OPEN]) &&
          (rt_head >= rq_mark[rq_head%RSV_OPEN]) && (rl_pending[s_ctx[n_seq]] == 0)) begin
        n_fit = rq_fit[rq_head%RSV_OPEN];
        if (n_fit < 0) mmu_answer(rq_tag[rq_head%RSV_OPEN], n_fit);
        rsv_rsp_valid = 1'b1;
        rsv_rsp_fit   = n_fit[0];
      end

      // units complete in order and abort under a kill
      for (n_port = 0; n_port < port_count; n_port = n_port + 1) begin
        cpl_valid[n_port] = 1'b0;
        if (u_count[n_port] > 0) begin
          n_seq = u_seq[n_port][0];
          if (killing_now(s_ctx[n_seq]) && (cycle >= abort_at)) begin
            cpl_valid[n_port] = 1'b1;
            n_status = `LMF_ST_ABORTED;
          end else if (cycle >= u_due[n_port][0]) begin
            cpl_valid[n_port] = 1'b1;
            n_status = s_force[n_seq][s_launches[n_seq]-1];
            if (n_status < 0) begin
              n_k = $urandom % 1000;
              if (n_k < rate_residue) begin
                n_status = `LMF_ST_RESIDUE;
                if ((n_port == 1) && ($urandom % 2)) begin
                  n_status  = `LMF_ST_TWIDDLE;
                  n_twiddle = n_twiddle + 1;
                end
              end else if (n_k < rate_residue + rate_fault) begin
                case ($urandom % 3)
                  0: n_status = `LMF_ST_UNCORR;
                  1: n_status = `LMF_ST_BUSERR;
                  default: n_status = `LMF_ST_ADDR;
                endcase
              end else n_status = `LMF_ST_CLEAN;
            end
          end
          if (cpl_valid[n_port]) begin
            cpl_tag[n_port*TAG_W+:TAG_W] = s_tag[n_seq][TAG_W-1:0];
            cpl_status[n_port*3+:3] = n_status[2:0];
          end
        end
        iss_ready[n_port] = !unit_hold[n_port] && (u_count[n_port] < unit_depth[n_port]) &&
            (exact_timing || (($urandom % 100) < ready_pct));
      end
    end
  end

  // =====================================================================
  // RANDOM JOBS
  // =====================================================================
  // A job over a few handles, so that runs collide often. Its declared peak is the page count of
  // the program run one micro-operation at a time, so it must never meet the quota rule.
  localparam GEN_HANDLES = 12;
  integer gen_mapped[0:GEN_HANDLES-1];

  function automatic integer gen_count_mapped;
    integer h;
    begin
      gen_count_mapped = 0;
      for (h = 0; h < GEN_HANDLES; h = h + 1) gen_count_mapped = gen_count_mapped + gen_mapped[h];
    end
  endfunction

  // A mapped run of cnt+1 handles, or -1.
  function automatic integer gen_source(input integer cnt);
    integer attempt;
    integer lo;
    integer h;
    integer ok;
    begin
      gen_source = -1;
      for (attempt = 0; attempt < 12; attempt = attempt + 1) begin
        if (gen_source < 0) begin
          lo = $urandom % (GEN_HANDLES - cnt);
          ok = 1;
          for (h = lo; h <= lo + cnt; h = h + 1) if (!gen_mapped[h]) ok = 0;
          if (ok) gen_source = lo;
        end
      end
    end
  endfunction

  task automatic gen_job(input integer c, input integer nops);
    integer begin_seq;
    integer seq;
    integer i;
    integer r;
    integer op;
    integer cnt;
    integer dst;
    integer s0;
    integer s1;
    integer s2;
    integer logn;
    integer pages;
    integer live;
    integer need;
    integer peak;
    integer h;
    begin
      add_begin(c, 0, begin_seq);
      for (h = 0; h < GEN_HANDLES; h = h + 1) gen_mapped[h] = 0;
      logn  = 10 + ($urandom % 2);
      pages = 1 << (logn - 10);
      peak  = 1;
      for (i = 0; i < nops; i = i + 1) begin
        cnt = $urandom % 2;
        dst = $urandom % (GEN_HANDLES - 1);
        s0  = gen_source(cnt);
        s1  = gen_source(cnt);
        s2  = gen_source(cnt);
        r   = $urandom % 100;
        if ((gen_count_mapped() < 2) || (s0 < 0)) r = 0;
        if ((r >= 81) && (r < 89) && (gen_count_mapped() <= 3)) r = 0;
        if (r < 12) op = `LMF_OP_LOAD;
        else if (r < 22) op = `LMF_OP_STORE;
        else if (r < 37) op = (r < 27) ? `LMF_OP_ADD : (r < 32) ? `LMF_OP_SUB : `LMF_OP_MUL;
        else if (r < 43) op = (r < 39) ? `LMF_OP_NEG : (r < 41) ? `LMF_OP_SMUL : `LMF_OP_COPY;
        else if (r < 51) op = `LMF_OP_MAC;
        else if (r < 54) op = `LMF_OP_BCONV;
        else if (r < 64) op = (r < 60) ? `LMF_OP_NTT_FWD : `LMF_OP_NTT_INV;
        else if (r < 70) op = (r < 67) ? `LMF_OP_AUTO_EVAL : `LMF_OP_MONO_SUB;
        else if (r < 72) op = `LMF_OP_EXTRACT;
        else if (r < 75) op = `LMF_OP_DECOMP;
        else if (r < 77) op = `LMF_OP_QREM;
        else if (r < 81) op = `LMF_OP_KEY_LOAD;
        else if (r < 89) op = `LMF_OP_FREE;
        else if (r < 91) op = `LMF_OP_FENCE;
        else if (r < 92) op = `LMF_OP_NOP;
        else op = `LMF_OP_RDIV;

        // operand shapes
        if ((op == `LMF_OP_ADD) || (op == `LMF_OP_SUB) || (op == `LMF_OP_MUL)) begin
          if (s1 < 0) s1 = s0;
        end
        if (op == `LMF_OP_MAC) begin
          if (s1 < 0) s1 = s0;
          if (s2 < 0) s2 = s0;
          if ($urandom % 2) dst = s2;
        end
        if ((op == `LMF_OP_BCONV) || (op == `LMF_OP_EXTRACT)) begin
          cnt = 0;
          s0  = gen_source(0);
          s2  = gen_source(0);
        end
        if (((op == `LMF_OP_NTT_FWD) || (op == `LMF_OP_NTT_INV)) && (($urandom % 5) < 2)) dst = s0;
        if (op == `LMF_OP_DECOMP) begin
          cnt = $urandom % 3;
          s0  = gen_source(0);
          dst = $urandom % (GEN_HANDLES - cnt);
        end
        if (op == `LMF_OP_QREM) begin
          cnt = 1;
          s0  = gen_source(0);
        end
        if (op == `LMF_OP_FREE) dst = s0;
        if ((op == `LMF_OP_FENCE) || (op == `LMF_OP_NOP)) cnt = 0;
        if (s1 < 0) s1 = 0;
        if (s2 < 0) s2 = 0;

        add_op(c, op[7:0], cnt, logn, dst, s0, s1, s2, seq);
        prepare(seq);

        // sequential page count
        live = pages * gen_count_mapped();
        need = s_alloc[seq] ? (s_dst_n[seq] + s_scratch[seq]) * pages : 0;
        if (live + need > peak) peak = live + need;
        for (h = s_dst_lo[seq]; h < s_dst_lo[seq] + s_dst_n[seq]; h = h + 1) begin
          gen_mapped[h] = s_free[seq] ? 0 : 1;
        end
      end
      add_op(c, `LMF_OP_JOB_END, 0, logn, 0, 0, 0, 0, seq);
      s_peak[begin_seq] = peak;
    end
  endtask

  // =====================================================================
  // RUN CONTROL
  // =====================================================================
  function automatic integer idle;
    integer c;
    integer p;
    begin
      idle = (offer_seq < 0) && (bind_head == bind_tail) && (result_head == result_tail) &&
          (rq_head == rq_tail) && !kill_active &&
          (kq_head == kq_tail) && (rt_head == rt_tail) && (rl_head == rl_tail);
      for (c = 0; c < ctx_count; c = c + 1) begin
        if ((q_head[c] != q_tail[c]) || (c_phase[c] != C_IDLE) || (c_window[c] != 0)) idle = 0;
      end
      for (p = 0; p < port_count; p = p + 1) if (u_count[p] != 0) idle = 0;
    end
  endfunction

  task automatic run_until_idle(input integer limit);
    integer start;
    begin
      start = cycle;
      while (!idle() && (cycle - start < limit)) @(posedge clk);
      repeat (4) @(posedge clk);
      if (!idle()) fail("traffic did not drain", cycle - start);
    end
  endtask

  // Checks that every entry of every job retired exactly once and the window is empty.
  task automatic final_checks;
    integer k;
    integer c;
    begin
      for (k = 0; k < seq_count; k = k + 1) begin
        if ((s_kind[k] == K_OP) && (s_state[k] != S_RETIRED) && (s_state[k] != S_FAILED) &&
            (s_state[k] != S_DROPPED))
          fail("entry never retired", k);
      end
      for (k = 0; k < slot_count; k = k + 1) begin
        if (u_dut.slot_valid[k]) fail("window slot still valid at the end", k);
      end
      for (c = 0; c < ctx_count; c = c + 1) begin
        if (!sb_ctx_empty[c] || !sb_ctx_credit[c]) fail("context not empty at the end", c);
      end
      if (n_evt_clean != n_clean_expect) fail("evt_retire_clean count differs", n_evt_clean);
      if (n_evt_retry != n_reissue) fail("evt_retry count differs", n_evt_retry);
    end
  endtask

endmodule
