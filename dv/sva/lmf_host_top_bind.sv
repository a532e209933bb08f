bind lmf_host_top lmf_host_top_chk u_lmf_host_top_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready (s_axil_wready),
    .s_axil_arready(s_axil_arready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .reg_wr_valid  (reg_wr_valid),
    .reg_rd_valid  (reg_rd_valid),
    .reg_addr      (reg_addr),
    .irq           (irq)
);
