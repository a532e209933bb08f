bind lmf_modsub lmf_modsub_chk #(
    .META_WIDTH(META_WIDTH),
    .LATENCY   (LATENCY)
) u_lmf_modsub_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (in_valid),
    .in_q          (in_q),
    .in_meta       (in_meta),
    .out_valid     (out_valid),
    .out_result    (out_result),
    .out_result_res(out_result_res),
    .out_meta      (out_meta),
    .out_err       (out_err)
);
