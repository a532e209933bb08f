bind lmf_mmu_top lmf_mmu_top_chk #(
    .PAGES(PAGES),
    .PORTS(`LMF_XLT_PORTS)
) u_lmf_mmu_top_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .bind_valid       (bind_valid),
    .bind_ready       (bind_ready),
    .bind_tag         (bind_tag),
    .bind_uop         (bind_uop),
    .bound_valid      (bound_valid),
    .bound_tag        (bound_tag),
    .bind_err         (bind_err),
    .bind_step_taken  (bind_step_valid && bind_step_ready),
    .bind_done_valid  (bind_done_valid),
    .rsv_req_valid    (rsv_req_valid),
    .rsv_req_ready    (rsv_req_ready),
    .rsv_req_tag      (rsv_req_tag),
    .rsv_rsp_valid    (rsv_rsp_valid),
    .rsv_rsp_fit      (rsv_rsp_fit),
    .rsv_rsp_final    (rsv_rsp_final),
    .xlt_req_valid    (xlt_req_valid),
    .xlt_req_ready    (xlt_req_ready),
    .xlt_req_tag      (xlt_req_tag),
    .xlt_req_opnd     (xlt_req_opnd),
    .xlt_req_limb     (xlt_req_limb),
    .xlt_req_block    (xlt_req_block),
    .xlt_rsp_valid    (xlt_rsp_valid),
    .adm_req_valid    (adm_req_valid),
    .adm_req_ready    (adm_req_ready),
    .adm_req_ctx      (adm_req_ctx),
    .adm_req_pages    (adm_req_pages),
    .jrel_valid       (jrel_valid),
    .jrel_ready       (jrel_ready),
    .jrel_ctx         (jrel_ctx),
    .jrel_done        (jrel_done),
    .kill_valid       (kill_valid),
    .kill_ack         (kill_ack),
    .own_req_valid    (own_req_valid),
    .own_rsp_valid    (own_rsp_valid),
    .own_rsp_owned    (own_rsp_owned),
    .own_rsp_committed(own_rsp_committed),
    .flt_valid        (flt_valid),
    .flt_code         (flt_code),
    .fatal            (fatal),
    .free_pages       (free_pages)
);

bind lmf_mmu_pool lmf_mmu_pool_chk #(
    .PAGES     (PAGES),
    .PAGE_IDX_W(PAGE_IDX_W),
    .COUNT_W   (ROW_W + 1)
) u_lmf_mmu_pool_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_busy(init_busy_reg),
    .push(push),
    .push_pages({
      push_page[7],
      push_page[6],
      push_page[5],
      push_page[4],
      push_page[3],
      push_page[2],
      push_page[1],
      push_page[0]
    }),
    .pop(pop),
    .head_valid(head_valid),
    .head_bad(head_bad),
    .head_pages({
      head_page[7],
      head_page[6],
      head_page[5],
      head_page[4],
      head_page[3],
      head_page[2],
      head_page[1],
      head_page[0]
    }),
    .lane_counts({
      lane_count[7],
      lane_count[6],
      lane_count[5],
      lane_count[4],
      lane_count[3],
      lane_count[2],
      lane_count[1],
      lane_count[0]
    }),
    .free_count(free_reg),
    .alloc_valid(alloc_valid),
    .alloc_done(alloc_done),
    .fatal_event(fatal_event),
    .alloc_count(alloc_count),
    .alloc_pages(alloc_pages),
    .rel_take(rel_valid && rel_ready),
    .rel_last(rel_last),
    .rel_pages(rel_pages),
    .rel_queued(relq_count)
);

bind lmf_mmu_ctl lmf_mmu_ctl_chk #(
    .CTX_W(CTX_W)
) u_lmf_mmu_ctl_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .relq_push   (relq_push_valid),
    .relq_count  (relq_count),
    .decq_push   (decq_push),
    .decq_count  (decq_count),
    .sweepq_push (sweepq_push),
    .sweepq_count(unused_sweepq_count),
    .init_busy   (init_busy_reg),
    .step_taken  (take_dec || take_sweep || take_ret || take_bind),
    .sweep_wait  (sweep_step_valid && !take_sweep),
    .sweep_take  (take_sweep),
    .sweep_kill  (sweep_step_kill),
    .window_take (take_ret),
    .window_room (window_room),
    .b_s0_valid  (b_s0_valid_reg),
    .b_s0_ctx    (b_s0_ctx),
    .b_s1_valid  (b_s1_valid_reg),
    .b_s1_ctx    (b_s1_ctx),
    .r_s0_sweep  (r_s0_latest_read),
    .r_s0_ctx    (r_s0_ctx),
    .r_s1_sweep  (r_s1_latest_read_reg),
    .r_s1_ctx    (r_s1_ctx)
);

bind lmf_mmu_ref lmf_mmu_ref_chk #(
    .REF_W   (REF_W),
    .VER_W   (VER_W),
    .VERSIONS(VERSIONS)
) u_lmf_mmu_ref_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .b_valid  (b_s2_valid_reg),
    .b_set    (b_s2_set_reg),
    .b_bad    (b_bad),
    .b_version(b_s2_version_reg),
    .b_value  (b_s2_value_reg),
    .r_valid  (r_s2_valid_reg),
    .r_two    (r_s2_two_reg),
    .r_bad    (r_bad),
    .r_version(r_s2_version_reg),
    .r_release(release_now)
);

bind lmf_mmu_rsv lmf_mmu_rsv_chk #(
    .PAGES  (PAGES),
    .CTXS   (CTXS),
    .COUNT_W(COUNT_W)
) u_lmf_mmu_rsv_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .peak      (peak_reg),
    .used      (used_reg),
    .unreserved(unreserved_reg),
    .adm_take  (adm_take),
    .adm_pages (adm_req_pages)
);

bind lmf_mmu_xlt lmf_mmu_xlt_chk u_lmf_mmu_xlt_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .alloc_valid    (alloc_valid),
    .alloc_done     (alloc_done),
    .alloc_for_write(r_write_reg && !r_rel_reg),
    .prel_valid     (prel_valid),
    .prel_queued    (prel_queued),
    .grow_valid     (grow_valid),
    .grow_count     (grow_count)
);

bind lmf_mmu_sweep lmf_mmu_sweep_chk #(
    .HANDLES (`LMF_HANDLES),
    .HANDLE_W(`LMF_HANDLE_W),
    .CTX_W   (CTX_W),
    .CTXS    (CTXS)
) u_lmf_mmu_sweep_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .kill_valid (kill_valid),
    .kill_ctx   (kill_ctx),
    .kill_ack   (kill_ack),
    .kill_swept (kill_swept_reg && kill_seen_reg && (kill_ctx_reg == kill_ctx)),
    .step_take  (step_valid && step_ready),
    .kill_step  (step_valid && step_ready && engine_kill_reg && (engine_ctx_reg == kill_ctx)),
    .step_ctx   (engine_ctx_reg),
    .step_handle(handle_reg),
    .dst_valid  (bind_step_take && (`LMF_MMU_STEP_KIND(bind_step) == `LMF_MMU_B_DST)),
    .dst_free   (`LMF_MMU_STEP_FREE(bind_step)),
    .dst_ctx    (`LMF_MMU_STEP_CTX(bind_step)),
    .dst_handle (`LMF_MMU_STEP_HANDLE(bind_step)),
    .engine_run (engine_reg == E_RUN),
    .engine_ctx (engine_ctx_reg),
    .clean      (clean)
);
