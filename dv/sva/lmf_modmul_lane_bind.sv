bind lmf_modmul_lane lmf_modmul_lane_chk #(
    .META_WIDTH(META_WIDTH),
    .LATENCY   (MUL_LATENCY)
) u_lmf_modmul_lane_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_q     (in_q),
    .in_meta  (in_meta),
    .out_valid(out_valid),
    .out_p    (out_p),
    .out_p_res(out_p_res),
    .out_meta (out_meta),
    .out_err  (out_err)
);
