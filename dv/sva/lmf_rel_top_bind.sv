bind lmf_rel_top lmf_rel_top_chk #(
    .UNITS(`LMF_REL_KILL_UNITS)
) u_lmf_rel_top_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .reg_wr_valid  (reg_wr_valid),
    .reg_rd_valid  (reg_rd_valid),
    .reg_addr      (reg_addr),
    .reg_wdata     (reg_wdata),
    .reg_rdata     (reg_rdata),
    .rel_fatal     (rel_fatal),
    .own_req_valid (own_req_valid),
    .own_rsp_valid (own_rsp_valid),
    .kill_valid    (kill_valid),
    .kill_ctx      (kill_ctx),
    .kill_code     (kill_code),
    .kill_ack_units(kill_ack_units),
    .kill_done     (kill_done)
);
