bind lmf_cmd_top lmf_cmd_top_chk u_lmf_cmd_top_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .desc_ready     (desc_ready),
    .cmd_ctx_idle   (cmd_ctx_idle),
    .disp_valid     (disp_valid),
    .disp_ready     (disp_ready),
    .disp_uop       (disp_uop),
    .sb_ctx_credit  (sb_ctx_credit),
    .kill_valid     (kill_valid),
    .kill_ctx       (kill_ctx),
    .kill_ack       (kill_ack),
    .cmd_fault_valid(cmd_fault_valid),
    .cmd_fault_ctx  (cmd_fault_ctx),
    .cmd_fault_code (cmd_fault_code),
    .end_push       (end_push),
    .push_ready     (push_ready)
);
