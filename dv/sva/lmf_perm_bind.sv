bind lmf_perm_top lmf_perm_top_chk #(
    .LANES(LANES)
) u_lmf_perm_top_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .iss_valid        (iss_valid),
    .iss_ready        (iss_ready),
    .iss_tag          (iss_tag),
    .cpl_valid        (cpl_valid),
    .cpl_tag          (cpl_tag),
    .cpl_status       (cpl_status),
    .xlt_req_valid    (xlt_req_valid),
    .xlt_req_ready    (xlt_req_ready),
    .xlt_req_fields   ({xlt_req_tag, xlt_req_opnd, xlt_req_limb, xlt_req_block}),
    .xlt_rsp_valid    (xlt_rsp_valid),
    .spm_rd_req_valid (spm_rd_req_valid),
    .spm_rd_req_ready (spm_rd_req_ready),
    .spm_rd_req_write (spm_rd_req_write),
    .spm_rd_req_addr  ({spm_rd_req_page, spm_rd_req_bank}),
    .spm_rd_rsp_valid (spm_rd_rsp_valid),
    .spm_wr_req_valid (spm_wr_req_valid),
    .spm_wr_req_ready (spm_wr_req_ready),
    .spm_wr_req_write (spm_wr_req_write),
    .spm_wr_req_addr  ({spm_wr_req_page, spm_wr_req_bank}),
    .spm_wr_req_wen   (spm_wr_req_wen),
    .spm_wr_req_wdata (spm_wr_req_wdata),
    .perm_wr_lane_page(perm_wr_lane_page),
    .spm_wr_err       (spm_wr_err),
    .kill_valid       (kill_valid),
    .kill_ack         (kill_ack),
    .op_coef          (op_coef)
);

bind lmf_perm_gen lmf_perm_gen_chk u_lmf_perm_gen_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .g3_valid_reg     (g3_valid_reg),
    .fifo_unused_ready(fifo_unused_ready),
    .pipe_valid_reg   (pipe_valid_reg),
    .spm_rsp_valid    (spm_rsp_valid),
    .users_dec        (users_dec),
    .users_dec_parity (users_dec_parity),
    .users_zero       (users_zero),
    .issue            (issue),
    .drop             (drop),
    .op_stop          (op_stop)
);

bind lmf_perm_stage lmf_perm_stage_chk u_lmf_perm_stage_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .op_coef     (op_coef),
    .op_stop     (op_stop),
    .alloc       (alloc),
    .alloc_ok    (alloc_ok),
    .rd_arrive   (rd_arrive),
    .arrive_group(rd_meta[6:5]),
    .held_reg    (held_reg),
    .count_0     (count_reg[0]),
    .count_1     (count_reg[1]),
    .count_2     (count_reg[2]),
    .select      (select),
    .credit_ok   (credit_ok)
);

bind lmf_perm_wbuf lmf_perm_wbuf_chk #(
    .DEPTH(DEPTH)
) u_lmf_perm_wbuf_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .free_reg     (free_reg),
    .credit_take  (credit_take),
    .push         (push),
    .used_reg     (used_reg),
    .head_valid   (head_valid),
    .head_ready   (head_ready),
    .spm_req_valid(spm_req_valid),
    .op_stop      (op_stop)
);

// The exponent fetch runs while the sequencers hold nothing.
bind lmf_perm_top lmf_fetch_share_chk u_lmf_fetch_share_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .fetch_holds(fetch_busy),
    .other_holds(main_xlt_valid || main_rd_valid || xlt_busy || gen_busy)
);
