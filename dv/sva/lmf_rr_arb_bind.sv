bind lmf_rr_arb lmf_rr_arb_chk #(
    .N(N)
) u_lmf_rr_arb_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(request),
    .advance(advance),
    .grant  (grant)
);
