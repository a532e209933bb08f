bind lmf_ntt_top lmf_ntt_top_chk #(
    .LANES(LANES)
) u_lmf_ntt_top_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .iss_valid       (iss_valid),
    .iss_ready       (iss_ready),
    .cpl_valid       (cpl_valid),
    .cpl_tag         (cpl_tag),
    .cpl_status      (cpl_status),
    .xlt_req_valid   (xlt_req_valid),
    .xlt_req_ready   (xlt_req_ready),
    .xlt_req_fields  ({xlt_req_tag, xlt_req_opnd, xlt_req_limb, xlt_req_block}),
    .spm_rd_req_valid(spm_rd_req_valid),
    .spm_rd_req_ready(spm_rd_req_ready),
    .spm_rd_req_addr ({spm_rd_req_page, spm_rd_req_bank}),
    .spm_wr_req_valid(spm_wr_req_valid),
    .spm_wr_req_ready(spm_wr_req_ready),
    .spm_wr_req_addr ({spm_wr_req_page, spm_wr_req_bank}),
    .spm_rd_req_write(spm_rd_req_write),
    .spm_wr_req_write(spm_wr_req_write),
    .tw_req_valid    (tw_req_valid),
    .tw_req_ready    (tw_req_ready),
    .tw_req_fields   ({tw_req_ctx, tw_req_addr, tw_req_beats, tw_req_q, tw_req_logn}),
    .tw_rd_valid     (tw_rd_valid),
    .tw_rd_slot      (tw_rd_slot),
    .tw_slot_ready   (tw_slot_ready),
    .kill_valid      (kill_valid),
    .kill_ack        (kill_ack),
    .slots_valid     (u_ctrl.valid_reg)
);

bind lmf_ntt_seq lmf_ntt_seq_chk #(
    .LANES(LANES)
) u_lmf_ntt_seq_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .delayed_valid  (delayed_valid),
    .ec_valid_reg   (ec_valid_reg),
    .ec_last        (ec_last),
    .load           (load),
    .row_reg        (row_reg),
    .gather_busy_reg(gather_busy_reg),
    .start_rows     (start_rows),
    .freed_rows     (freed_rows),
    .rf_pop         (rf_pop),
    .rf_valid       (rf_valid),
    .wb_alloc_valid (wb_alloc_valid),
    .wb_ok          (wb_ok),
    .xlt_failed     (xlt_failed),
    .xlt_open_reg   (u_pages.xlt_open_reg)
);

bind lmf_ntt_core lmf_ntt_core_chk u_lmf_ntt_core_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .chain    (chain),
    .side     (side),
    .lc_valid (lc_valid),
    .lc_radix4(lc_radix4),
    .oc_valid (oc_valid)
);

bind lmf_ntt_wbuf lmf_ntt_wbuf_chk #(
    .LANES(LANES)
) u_lmf_ntt_wbuf_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .used_reg       (used_reg),
    .ready_reg      (ready_reg),
    .done_mask      (done_mask),
    .alloc_mask     (alloc_mask),
    .pop            (pop),
    .spm_wr_err     (spm_wr_err),
    .check_valid_reg(check_valid_reg)
);
