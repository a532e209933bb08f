bind lmf_spm_scrub lmf_spm_scrub_chk #(
    .PAGES (PAGES),
    .ADDR_W(ADDR_W)
) u_lmf_spm_scrub_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .grant    (grant),
    .request  (request),
    .write    (write),
    .init     (init),
    .capture  (capture),
    .init_done(init_done),
    .err_valid(err_valid),
    .addr     (addr)
);
