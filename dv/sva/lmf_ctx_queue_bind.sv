bind lmf_ctx_queue lmf_ctx_queue_chk u_lmf_ctx_queue_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .halt       (halt),
    .queue_count(queue_count),
    .fetch_pick (fetch_pick),
    .fetch_ctx  (fetch_ctx),
    .fetch_beats(fetch_beats),
    .disp_pick  (disp_pick),
    .disp_ctx   (disp_ctx),
    .out_push   (out_push),
    .out_ready  (out_ready)
);
