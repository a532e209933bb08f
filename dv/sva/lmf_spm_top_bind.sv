bind lmf_spm_top lmf_spm_top_chk #(
    .LANES(LANES),
    .PAGES(PAGES)
) u_lmf_spm_top_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .spm_req_valid    (spm_req_valid),
    .spm_req_ready    (spm_req_ready),
    .spm_req_write    (spm_req_write),
    .spm_req_bank     (spm_req_bank),
    .spm_req_page     (spm_req_page),
    .spm_rsp_valid    (spm_rsp_valid),
    .spm_wr_err       (spm_wr_err),
    .spm_init_done    (spm_init_done),
    .spm_evt_corrected(spm_evt_corrected),
    .scrub_err_valid  (scrub_err_valid),
    .port_grant       (port_grant),
    .scrub_grant      (scrub_grant)
);
