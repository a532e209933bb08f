bind lmf_dma_drain lmf_dma_drain_chk #(
    .ROW_W(ROW_W)
) u_lmf_dma_drain_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .spm_wr_req_valid(spm_wr_req_valid),
    .spm_wr_req_ready(spm_wr_req_ready),
    .spm_wr_req_addr ({spm_wr_req_page, spm_wr_req_bank}),
    .spm_wr_req_wdata(spm_wr_req_wdata),
    .head_full       (head_full),
    .rd_valid        (rd_valid),
    .rd_grant        (rd_grant),
    .in_valid        (in_valid),
    .in_ready        (in_ready)
);
