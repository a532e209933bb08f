bind lmf_bfly_r2 lmf_bfly_r2_chk #(
    .META_WIDTH(META_WIDTH),
    .LATENCY   (LATENCY)
) u_lmf_bfly_r2_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_q     (in_q),
    .in_meta  (in_meta),
    .out_valid(out_valid),
    .out_x    (out_x),
    .out_x_res(out_x_res),
    .out_y    (out_y),
    .out_y_res(out_y_res),
    .out_meta (out_meta),
    .out_err  (out_err)
);
