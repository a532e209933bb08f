bind lmf_rel_wdog lmf_rel_wdog_chk u_lmf_rel_wdog_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .job_active  (job_active),
    .log_pend_reg(log_pend_reg),
    .expired     (expired)
);
