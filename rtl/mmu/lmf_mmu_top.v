// Polynomial memory manager: handle versions, page translation, free pages and per-context reservations.
`include "lmf_defs.vh"
`include "lmf_mmu_defs.vh"

module lmf_mmu_top #(
    parameter PAGES = 2048,
    parameter LANES = 256,
    // Mapped versions hold at least one page each, except the discarded latest versions of the one
    // context being killed. In-flight destination and scratch versions of the window may hold none,
    // and 1,024 more numbers cover both with room for releases in flight.
    parameter VERSIONS = (PAGES + 1024 < 4096) ? PAGES + 1024 : 4096
) (
    input wire clk,
    input wire rst_n,

    // binding, reservation and retire
    input  wire                    bind_valid,
    output wire                    bind_ready,
    input  wire [  `LMF_TAG_W-1:0] bind_tag,
    input  wire [  `LMF_UOP_W-1:0] bind_uop,
    output wire                    bound_valid,
    output wire [  `LMF_TAG_W-1:0] bound_tag,
    output wire                    bind_err,
    output wire [`LMF_FAULT_W-1:0] bind_err_code,
    input  wire                    rsv_req_valid,
    output wire                    rsv_req_ready,
    input  wire [  `LMF_TAG_W-1:0] rsv_req_tag,
    output wire                    rsv_rsp_valid,
    output wire                    rsv_rsp_fit,
    output wire                    rsv_rsp_final,
    input  wire                    ret_valid,
    input  wire [  `LMF_TAG_W-1:0] ret_tag,
    input  wire                    ret_commit,

    // translation, one port per unit
    input  wire [                             `LMF_XLT_PORTS-1:0] xlt_req_valid,
    output wire [                             `LMF_XLT_PORTS-1:0] xlt_req_ready,
    input  wire [                  `LMF_XLT_PORTS*`LMF_TAG_W-1:0] xlt_req_tag,
    input  wire [                 `LMF_XLT_PORTS*`LMF_OPND_W-1:0] xlt_req_opnd,
    input  wire [                  `LMF_XLT_PORTS*`LMF_CNT_W-1:0] xlt_req_limb,
    input  wire [            `LMF_XLT_PORTS*`LMF_BLOCK_IDX_W-1:0] xlt_req_block,
    output wire [                             `LMF_XLT_PORTS-1:0] xlt_rsp_valid,
    output wire [`LMF_XLT_PORTS*`LMF_BLOCK_PAGES*`LMF_PAGE_W-1:0] xlt_rsp_pages,
    output wire [                             `LMF_XLT_PORTS-1:0] xlt_rsp_err,

    // job control
    input  wire                  adm_req_valid,
    output wire                  adm_req_ready,
    input  wire [`LMF_CTX_W-1:0] adm_req_ctx,
    input  wire [          11:0] adm_req_pages,
    input  wire                  jrel_valid,
    output wire                  jrel_ready,
    input  wire [`LMF_CTX_W-1:0] jrel_ctx,
    output wire                  jrel_done,

    // context kill
    input  wire                  kill_valid,
    input  wire [`LMF_CTX_W-1:0] kill_ctx,
    output wire                  kill_ack,

    // owner lookup for the scrubber
    input  wire                   own_req_valid,
    input  wire [`LMF_PAGE_W-1:0] own_req_page,
    output wire                   own_rsp_valid,
    output wire [ `LMF_CTX_W-1:0] own_rsp_ctx,
    output wire                   own_rsp_committed,
    output wire                   own_rsp_owned,

    // faults and status
    output wire                    flt_valid,
    output wire [  `LMF_CTX_W-1:0] flt_ctx,
    output wire [`LMF_FAULT_W-1:0] flt_code,
    output wire [            31:0] flt_info,
    output wire                    fatal,
    output wire [            11:0] free_pages
);

  localparam CTXS = `LMF_CTXS;
  localparam CTX_W = `LMF_CTX_W;
  localparam TAG_W = `LMF_TAG_W;
  localparam VER_W = `LMF_MMU_VER_W;
  localparam STEP_W = `LMF_MMU_STEP_W;
  localparam SLOTS = `LMF_WINDOW;
  localparam STATE_W = `LMF_MMU_SLOT_STATE_W;
  localparam COUNT_W = `LMF_MMU_COUNT_W;
  localparam NEED_W = `LMF_MMU_NEED_W;
  localparam PAGE_IDX_W = $clog2(PAGES);
  localparam VID_CODE_W = VER_W + 7;
  localparam integer VERSIONS_LAST = VERSIONS - 1;
  localparam [VER_W-1:0] VID_LAST = VERSIONS_LAST[VER_W-1:0];
  localparam [VER_W-1:0] VID_ONE = 1;

  // READY GATING
  // Every ready is forced low while rst_n is low, including the first cycle of a reset, so no
  // transfer is taken while the logic behind a port is in reset.
  wire                      bind_ready_int;
  wire                      rsv_req_ready_int;
  wire [`LMF_XLT_PORTS-1:0] xlt_req_ready_int;
  wire                      adm_req_ready_int;
  wire                      jrel_ready_int;

  assign bind_ready    = bind_ready_int && rst_n;
  assign rsv_req_ready = rsv_req_ready_int && rst_n;
  assign xlt_req_ready = xlt_req_ready_int & {`LMF_XLT_PORTS{rst_n}};
  assign adm_req_ready = adm_req_ready_int && rst_n;
  assign jrel_ready    = jrel_ready_int && rst_n;

  // SLOT RECORD
  wire [      SLOTS*STATE_W-1:0] slot_state_flat;
  wire [        SLOTS*CTX_W-1:0] slot_ctx_flat;
  wire [  SLOTS*`LMF_LOGN_W-1:0] slot_logn_flat;
  wire [              SLOTS-1:0] slot_free_flat;
  wire [    SLOTS*5*COUNT_W-1:0] slot_counts_flat;
  wire [SLOTS*`LMF_HANDLE_W-1:0] slot_dst_flat;
  wire [       SLOTS*NEED_W-1:0] slot_need_flat;
  wire [       SLOTS*NEED_W-1:0] slot_charge_flat;
  wire [       SLOTS*NEED_W-1:0] slot_alloc_flat;

  wire                           open_valid;
  wire [              TAG_W-1:0] open_tag;
  wire [              CTX_W-1:0] open_ctx;
  wire [        `LMF_LOGN_W-1:0] open_logn;
  wire                           open_free;
  wire [          5*COUNT_W-1:0] open_counts;
  wire [      `LMF_HANDLE_W-1:0] open_dst;
  wire [             NEED_W-1:0] open_need;
  wire                           record_bound_valid;
  wire [              TAG_W-1:0] record_bound_tag;
  wire                           record_bound_err;
  wire                           claim_ret_valid;
  wire [              TAG_W-1:0] claim_ret_tag;
  wire                           claim_undo_valid;
  wire [              TAG_W-1:0] claim_undo_tag;
  wire                           close_valid;
  wire [              TAG_W-1:0] close_tag;
  wire                           close_bare_valid;
  wire [              TAG_W-1:0] close_bare_tag;
  wire                           charge_valid;
  wire [              TAG_W-1:0] charge_tag;
  wire                           grow_valid;
  wire [              TAG_W-1:0] grow_tag;
  wire [                    3:0] grow_count;

  lmf_mmu_slot u_slot (
      .clk             (clk),
      .rst_n           (rst_n),
      .open_valid      (open_valid),
      .open_tag        (open_tag),
      .open_ctx        (open_ctx),
      .open_logn       (open_logn),
      .open_free       (open_free),
      .open_counts     (open_counts),
      .open_dst        (open_dst),
      .open_need       (open_need),
      .bound_valid     (record_bound_valid),
      .bound_tag       (record_bound_tag),
      .bound_err       (record_bound_err),
      .claim_ret_valid (claim_ret_valid),
      .claim_ret_tag   (claim_ret_tag),
      .claim_undo_valid(claim_undo_valid),
      .claim_undo_tag  (claim_undo_tag),
      .close_valid     (close_valid),
      .close_tag       (close_tag),
      .close_bare_valid(close_bare_valid),
      .close_bare_tag  (close_bare_tag),
      .charge_valid    (charge_valid),
      .charge_tag      (charge_tag),
      .grow_valid      (grow_valid),
      .grow_tag        (grow_tag),
      .grow_count      (grow_count),
      .state_flat      (slot_state_flat),
      .ctx_flat        (slot_ctx_flat),
      .logn_flat       (slot_logn_flat),
      .free_flat       (slot_free_flat),
      .counts_flat     (slot_counts_flat),
      .dst_flat        (slot_dst_flat),
      .need_flat       (slot_need_flat),
      .charge_flat     (slot_charge_flat),
      .alloc_flat      (slot_alloc_flat)
  );

  // VERSION NUMBERS
  // Numbers not used since reset come from a counter, and released numbers queue in the free list
  // behind them. That is the order of a list filled with every number at reset, without the
  // VERSIONS cycles the fill would hold off the first admission.
  wire                          ctl_init_done;
  wire                          pool_init_done;
  reg                           fresh_valid_reg;
  reg  [             VER_W-1:0] fresh_version_reg;
  wire                          list_valid;
  wire [        VID_CODE_W-1:0] list_code;
  wire [             VER_W-1:0] list_version;
  wire                          list_bad;
  wire                          vid_head_valid;
  wire [             VER_W-1:0] vid_version;
  wire                          vid_bad;
  wire                          unused_vid_corrected;
  wire                          vid_pop;
  wire                          vdone_valid;
  wire [             VER_W-1:0] vdone_version;
  wire [             CTX_W-1:0] vdone_ctx;
  wire [        VID_CODE_W-1:0] vid_push_code;
  wire                          unused_vid_ready;
  wire [$clog2(VERSIONS+1)-1:0] unused_vid_count;
  wire                          init_done = ctl_init_done && pool_init_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_valid_reg   <= 1'b1;
      fresh_version_reg <= {VER_W{1'b0}};
    end else if (fresh_valid_reg && vid_pop) begin
      fresh_version_reg <= fresh_version_reg + VID_ONE;
      if (fresh_version_reg == VID_LAST) fresh_valid_reg <= 1'b0;
    end
  end

  lmf_mmu_ecc_enc #(
      .WIDTH(VER_W)
  ) u_vid_enc (
      .data(vdone_version),
      .code(vid_push_code)
  );

  lmf_fifo #(
      .WIDTH(VID_CODE_W),
      .DEPTH(VERSIONS)
  ) u_vid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(vdone_valid),
      .s_ready(unused_vid_ready),
      .s_data (vid_push_code),
      .m_valid(list_valid),
      .m_ready(!fresh_valid_reg && (vid_pop || (list_valid && list_bad))),
      .m_data (list_code),
      .count  (unused_vid_count)
  );

  lmf_mmu_ecc_dec #(
      .WIDTH(VER_W)
  ) u_vid_dec (
      .code         (list_code),
      .data         (list_version),
      .corrected    (unused_vid_corrected),
      .uncorrectable(list_bad)
  );

  assign vid_head_valid = fresh_valid_reg || list_valid;
  assign vid_version    = fresh_valid_reg ? fresh_version_reg : list_version;
  assign vid_bad        = !fresh_valid_reg && list_bad;

  // BIND
  wire [  CTXS-1:0] closing;
  wire              bind_step_valid;
  wire              bind_step_ready;
  wire [STEP_W-1:0] bind_step;
  wire              bind_done_valid;
  wire              bind_done_err;
  wire              bind_done_unmapped;
  wire              bind_busy;
  wire [ CTX_W-1:0] bind_busy_ctx;
  wire              bind_unmapped;

  lmf_mmu_bind #(
      .LANES(LANES)
  ) u_bind (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .bind_valid     (bind_valid),
      .bind_ready     (bind_ready_int),
      .bind_tag       (bind_tag),
      .bind_uop       (bind_uop),
      .result_valid   (bound_valid),
      .result_tag     (bound_tag),
      .result_err     (bind_err),
      .result_unmapped(bind_unmapped),
      .slot_state_flat(slot_state_flat),
      .closing        (closing),
      .vid_valid      (vid_head_valid && !vid_bad),
      .vid_version    (vid_version),
      .vid_pop        (vid_pop),
      .step_valid     (bind_step_valid),
      .step_ready     (bind_step_ready),
      .step           (bind_step),
      .done_valid     (bind_done_valid),
      .done_err       (bind_done_err),
      .done_unmapped  (bind_done_unmapped),
      .open_valid     (open_valid),
      .open_tag       (open_tag),
      .open_ctx       (open_ctx),
      .open_logn      (open_logn),
      .open_free      (open_free),
      .open_counts    (open_counts),
      .open_dst       (open_dst),
      .open_need      (open_need),
      .bound_valid    (record_bound_valid),
      .bound_tag      (record_bound_tag),
      .bound_err      (record_bound_err),
      .busy           (bind_busy),
      .busy_ctx       (bind_busy_ctx)
  );

  // RETIRE
  wire              ret_step_valid;
  wire              ret_step_ready;
  wire [STEP_W-1:0] ret_step;
  wire              refund_valid;
  wire [ CTX_W-1:0] refund_ctx;
  wire [NEED_W-1:0] refund_pages;

  lmf_mmu_ret u_ret (
      .clk             (clk),
      .rst_n           (rst_n),
      .ret_valid       (ret_valid),
      .ret_tag         (ret_tag),
      .ret_commit      (ret_commit),
      .slot_state_flat (slot_state_flat),
      .slot_ctx_flat   (slot_ctx_flat),
      .slot_free_flat  (slot_free_flat),
      .slot_counts_flat(slot_counts_flat),
      .slot_dst_flat   (slot_dst_flat),
      .slot_charge_flat(slot_charge_flat),
      .slot_alloc_flat (slot_alloc_flat),
      .closing         (closing),
      .claim_ret_valid (claim_ret_valid),
      .claim_ret_tag   (claim_ret_tag),
      .claim_undo_valid(claim_undo_valid),
      .claim_undo_tag  (claim_undo_tag),
      .close_valid     (close_valid),
      .close_tag       (close_tag),
      .close_bare_valid(close_bare_valid),
      .close_bare_tag  (close_bare_tag),
      .refund_valid    (refund_valid),
      .refund_ctx      (refund_ctx),
      .refund_pages    (refund_pages),
      .step_valid      (ret_step_valid),
      .step_ready      (ret_step_ready),
      .step            (ret_step)
  );

  // SWEEP
  wire [  CTXS-1:0] clean;
  wire              kill_start;
  wire [ CTX_W-1:0] kill_start_ctx;
  wire              jrel_start;
  wire [ CTX_W-1:0] jrel_start_ctx;
  wire              sweep_step_valid;
  wire              sweep_step_ready;
  wire [STEP_W-1:0] sweep_step;
  wire              sweep_step_kill;

  lmf_mmu_sweep u_sweep (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .jrel_valid    (jrel_valid),
      .jrel_ready    (jrel_ready_int),
      .jrel_ctx      (jrel_ctx),
      .jrel_done     (jrel_done),
      .kill_valid    (kill_valid),
      .kill_ctx      (kill_ctx),
      .kill_ack      (kill_ack),
      .bind_busy     (bind_busy),
      .bind_busy_ctx (bind_busy_ctx),
      .bind_step_take(bind_step_valid && bind_step_ready),
      .bind_step     (bind_step),
      .clean         (clean),
      .closing       (closing),
      .kill_start    (kill_start),
      .kill_start_ctx(kill_start_ctx),
      .jrel_start    (jrel_start),
      .jrel_start_ctx(jrel_start_ctx),
      .step_valid    (sweep_step_valid),
      .step_ready    (sweep_step_ready),
      .step          (sweep_step),
      .step_kill     (sweep_step_kill)
  );

  // CONTROL PIPELINE
  wire               bt_wr_valid;
  wire [       10:0] bt_wr_addr;
  wire [       19:0] bt_wr_code;
  wire               dclr_valid;
  wire [  VER_W-1:0] dclr_version;
  wire [  CTX_W-1:0] dclr_ctx;
  wire               cset_valid;
  wire [  VER_W-1:0] cset_version;
  wire               vnew_valid;
  wire [  CTX_W-1:0] vnew_ctx;
  wire               relq_valid;
  wire               relq_ready;
  wire [  VER_W-1:0] relq_version;
  wire [      `LMF_MMU_CTL_STAGES-1:0] ctl_busy;
  wire [`LMF_MMU_CTL_STAGES*CTX_W-1:0] ctl_stage_ctx;
  wire [        1:0] decq_push_valid;
  wire [2*CTX_W-1:0] decq_push_ctx;
  wire               decq_pop_valid;
  wire [  CTX_W-1:0] decq_pop_ctx;
  wire               relq_push_valid;
  wire [  CTX_W-1:0] relq_push_ctx;
  wire               ctl_flt;
  wire [  CTX_W-1:0] ctl_flt_ctx;
  wire [       31:0] ctl_flt_info;
  wire               ctl_fatal;

  lmf_mmu_ctl #(
      .VERSIONS(VERSIONS)
  ) u_ctl (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (ctl_init_done),
      .bind_step_valid   (bind_step_valid),
      .bind_step_ready   (bind_step_ready),
      .bind_step         (bind_step),
      .ret_step_valid    (ret_step_valid),
      .ret_step_ready    (ret_step_ready),
      .ret_step          (ret_step),
      .sweep_step_valid  (sweep_step_valid),
      .sweep_step_ready  (sweep_step_ready),
      .sweep_step        (sweep_step),
      .sweep_step_kill   (sweep_step_kill),
      .bind_done_valid   (bind_done_valid),
      .bind_done_err     (bind_done_err),
      .bind_done_unmapped(bind_done_unmapped),
      .bt_wr_valid       (bt_wr_valid),
      .bt_wr_addr        (bt_wr_addr),
      .bt_wr_code        (bt_wr_code),
      .dclr_valid        (dclr_valid),
      .dclr_version      (dclr_version),
      .dclr_ctx          (dclr_ctx),
      .cset_valid        (cset_valid),
      .cset_version      (cset_version),
      .vnew_valid        (vnew_valid),
      .vnew_ctx          (vnew_ctx),
      .relq_valid        (relq_valid),
      .relq_ready        (relq_ready),
      .relq_version      (relq_version),
      .busy              (ctl_busy),
      .stage_ctx         (ctl_stage_ctx),
      .decq_push_valid   (decq_push_valid),
      .decq_push_ctx     (decq_push_ctx),
      .decq_pop_valid    (decq_pop_valid),
      .decq_pop_ctx      (decq_pop_ctx),
      .relq_push_valid   (relq_push_valid),
      .relq_push_ctx     (relq_push_ctx),
      .flt_event         (ctl_flt),
      .flt_event_ctx     (ctl_flt_ctx),
      .flt_event_info    (ctl_flt_info),
      .fatal_event       (ctl_fatal)
  );

  // PAGE PIPELINE
  wire                    alloc_valid;
  wire [             3:0] alloc_count;
  wire [       CTX_W-1:0] alloc_ctx;
  wire [       VER_W-1:0] alloc_version;
  wire                    alloc_done;
  wire [8*PAGE_IDX_W-1:0] alloc_pages;
  wire                    prel_valid;
  wire                    prel_ready;
  wire [       CTX_W-1:0] prel_ctx;
  wire [             2:0] prel_last;
  wire [8*PAGE_IDX_W-1:0] prel_pages;
  wire [             2:0] prel_queued;
  wire                    xlt_flt;
  wire [       CTX_W-1:0] xlt_flt_ctx;
  wire [            31:0] xlt_flt_info;
  wire                    xlt_fatal;

  lmf_mmu_xlt #(
      .PAGES   (PAGES),
      .LANES   (LANES),
      .VERSIONS(VERSIONS)
  ) u_xlt (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .xlt_req_valid   (xlt_req_valid),
      .xlt_req_ready   (xlt_req_ready_int),
      .xlt_req_tag     (xlt_req_tag),
      .xlt_req_opnd    (xlt_req_opnd),
      .xlt_req_limb    (xlt_req_limb),
      .xlt_req_block   (xlt_req_block),
      .xlt_rsp_valid   (xlt_rsp_valid),
      .xlt_rsp_pages   (xlt_rsp_pages),
      .xlt_rsp_err     (xlt_rsp_err),
      .slot_state_flat (slot_state_flat),
      .slot_ctx_flat   (slot_ctx_flat),
      .slot_logn_flat  (slot_logn_flat),
      .slot_free_flat  (slot_free_flat),
      .slot_counts_flat(slot_counts_flat),
      .slot_charge_flat(slot_charge_flat),
      .slot_alloc_flat (slot_alloc_flat),
      .grow_valid      (grow_valid),
      .grow_tag        (grow_tag),
      .grow_count      (grow_count),
      .bt_wr_valid     (bt_wr_valid),
      .bt_wr_addr      (bt_wr_addr),
      .bt_wr_code      (bt_wr_code),
      .dclr_valid      (dclr_valid),
      .dclr_version    (dclr_version),
      .dclr_ctx        (dclr_ctx),
      .relq_valid      (relq_valid),
      .relq_ready      (relq_ready),
      .relq_version    (relq_version),
      .alloc_valid     (alloc_valid),
      .alloc_count     (alloc_count),
      .alloc_ctx       (alloc_ctx),
      .alloc_version   (alloc_version),
      .alloc_done      (alloc_done),
      .alloc_pages     (alloc_pages),
      .prel_valid      (prel_valid),
      .prel_ctx        (prel_ctx),
      .prel_last       (prel_last),
      .prel_pages      (prel_pages),
      .prel_queued     (prel_queued),
      .vdone_valid     (vdone_valid),
      .vdone_version   (vdone_version),
      .vdone_ctx       (vdone_ctx),
      .flt_event       (xlt_flt),
      .flt_event_ctx   (xlt_flt_ctx),
      .flt_event_info  (xlt_flt_info),
      .fatal_event     (xlt_fatal)
  );

  // PAGE POOL
  wire             took_valid;
  wire [CTX_W-1:0] took_ctx;
  wire [      3:0] took_count;
  wire             gave_valid;
  wire [CTX_W-1:0] gave_ctx;
  wire [      3:0] gave_count;
  wire             pool_fatal;

  lmf_mmu_pool #(
      .PAGES   (PAGES),
      .VERSIONS(VERSIONS)
  ) u_pool (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_done           (pool_init_done),
      .alloc_valid         (alloc_valid),
      .alloc_count         (alloc_count),
      .alloc_ctx           (alloc_ctx),
      .alloc_version       (alloc_version),
      .alloc_done          (alloc_done),
      .alloc_pages         (alloc_pages),
      .rel_valid           (prel_valid),
      .rel_ready           (prel_ready),
      .rel_ctx             (prel_ctx),
      .rel_last            (prel_last),
      .rel_pages           (prel_pages),
      .rel_queued          (prel_queued),
      .took_valid          (took_valid),
      .took_ctx            (took_ctx),
      .took_count          (took_count),
      .gave_valid          (gave_valid),
      .gave_ctx            (gave_ctx),
      .gave_count          (gave_count),
      .commit_set_valid    (cset_valid),
      .commit_set_version  (cset_version),
      .commit_clear_valid  (vdone_valid),
      .commit_clear_version(vdone_version),
      .own_req_valid       (own_req_valid),
      .own_req_page        (own_req_page),
      .own_rsp_valid       (own_rsp_valid),
      .own_rsp_ctx         (own_rsp_ctx),
      .own_rsp_committed   (own_rsp_committed),
      .own_rsp_owned       (own_rsp_owned),
      .free_pages          (free_pages),
      .fatal_event         (pool_fatal)
  );

  // RESERVATIONS
  wire [12:0] unused_unreserved;

  lmf_mmu_rsv #(
      .PAGES(PAGES)
  ) u_rsv (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .fatal          (fatal),
      .adm_req_valid  (adm_req_valid),
      .adm_req_ready  (adm_req_ready_int),
      .adm_req_ctx    (adm_req_ctx),
      .adm_req_pages  (adm_req_pages),
      .rsv_req_valid  (rsv_req_valid),
      .rsv_req_ready  (rsv_req_ready_int),
      .rsv_req_tag    (rsv_req_tag),
      .rsv_rsp_valid  (rsv_rsp_valid),
      .rsv_rsp_fit    (rsv_rsp_fit),
      .rsv_rsp_final  (rsv_rsp_final),
      .slot_state_flat(slot_state_flat),
      .slot_ctx_flat  (slot_ctx_flat),
      .slot_need_flat (slot_need_flat),
      .charge_valid   (charge_valid),
      .charge_tag     (charge_tag),
      .refund_valid   (refund_valid),
      .refund_ctx     (refund_ctx),
      .refund_pages   (refund_pages),
      .took_valid     (took_valid),
      .took_ctx       (took_ctx),
      .took_count     (took_count),
      .gave_valid     (gave_valid),
      .gave_ctx       (gave_ctx),
      .gave_count     (gave_count),
      .vnew_valid     (vnew_valid),
      .vnew_ctx       (vnew_ctx),
      .vdone_valid    (vdone_valid),
      .vdone_ctx      (vdone_ctx),
      .stage_busy     (ctl_busy),
      .stage_ctx      (ctl_stage_ctx),
      .decq_push_valid(decq_push_valid),
      .decq_push_ctx  (decq_push_ctx),
      .decq_pop_valid (decq_pop_valid),
      .decq_pop_ctx   (decq_pop_ctx),
      .relq_push_valid(relq_push_valid),
      .relq_push_ctx  (relq_push_ctx),
      .prel_valid     (prel_valid),
      .prel_ctx       (prel_ctx),
      .prel_last      (prel_last),
      .closing        (closing),
      .kill_start     (kill_start),
      .kill_start_ctx (kill_start_ctx),
      .jrel_start     (jrel_start),
      .jrel_start_ctx (jrel_start_ctx),
      .clean          (clean),
      .unreserved     (unused_unreserved)
  );

  // FAULTS
  // A second report in the same cycle is dropped. Its context is faulted anyway, or fatal is set.
  reg             flt_valid_reg;
  reg [CTX_W-1:0] flt_ctx_reg;
  reg [     31:0] flt_info_reg;
  reg             fatal_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      flt_valid_reg <= 1'b0;
      flt_ctx_reg   <= {CTX_W{1'b0}};
      flt_info_reg  <= 32'd0;
      fatal_reg     <= 1'b0;
    end else begin
      flt_valid_reg <= ctl_flt || xlt_flt;
      flt_ctx_reg   <= ctl_flt ? ctl_flt_ctx : xlt_flt_ctx;
      flt_info_reg  <= ctl_flt ? ctl_flt_info : xlt_flt_info;
      if (ctl_fatal || xlt_fatal || pool_fatal || (vid_head_valid && vid_bad)) fatal_reg <= 1'b1;
    end
  end

  assign flt_valid = flt_valid_reg;
  assign flt_ctx   = flt_ctx_reg;
  assign flt_code  = `LMF_FAULT_CTRL_ECC;
  assign flt_info  = flt_info_reg;
  assign fatal     = fatal_reg;

  // BIND ERROR CODE
  // An unmapped source limb anywhere in the bind outranks a degree or prime mismatch.
  assign bind_err_code = bind_unmapped ? `LMF_FAULT_UNMAPPED : `LMF_FAULT_PARAM;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_top = ^{
      prel_ready, unused_unreserved, unused_vid_count, unused_vid_corrected, unused_vid_ready
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
