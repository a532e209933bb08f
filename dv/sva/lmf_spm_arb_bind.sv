bind lmf_spm_arb lmf_spm_arb_chk #(
    .PORTS(PORTS)
) u_lmf_spm_arb_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .port_request (port_request),
    .scrub_request(scrub_request),
    .scrub_urgent (scrub_urgent),
    .port_grant   (port_grant),
    .scrub_grant  (scrub_grant)
);
