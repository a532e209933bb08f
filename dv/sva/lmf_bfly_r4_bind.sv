bind lmf_bfly_r4 lmf_bfly_r4_chk #(
    .META_WIDTH(META_WIDTH),
    .LATENCY   (LATENCY)
) u_lmf_bfly_r4_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_q      (in_q),
    .in_meta   (in_meta),
    .out_valid (out_valid),
    .out_z0    (out_z0),
    .out_z0_res(out_z0_res),
    .out_z1    (out_z1),
    .out_z1_res(out_z1_res),
    .out_z2    (out_z2),
    .out_z2_res(out_z2_res),
    .out_z3    (out_z3),
    .out_z3_res(out_z3_res),
    .out_meta  (out_meta),
    .out_err   (out_err)
);
