bind lmf_ctx_admit lmf_ctx_admit_chk u_lmf_ctx_admit_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .enq_valid (enq_valid),
    .enq_ctx   (enq_ctx),
    .remove    (remove),
    .load      (load),
    .oldest_ctx(oldest_ctx)
);
