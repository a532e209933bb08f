bind lmf_mau_top lmf_mau_top_chk #(
    .LANES(LANES),
    .RESULT_DEPTH(RESULT_DEPTH),
    .RESULT_COUNT_W(RESULT_COUNT_W)
) u_lmf_mau_top_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .iss_ready         (iss_ready),
    .cpl_valid         (cpl_valid),
    .cpl_status        (cpl_status),
    .kill_valid        (kill_valid),
    .kill_ack          (kill_ack),
    .xlt_req_valid     (xlt_req_valid),
    .xlt_req_ready     (xlt_req_ready),
    .xlt_req_fields    ({xlt_req_tag, xlt_req_opnd, xlt_req_limb, xlt_req_block}),
    .req_valid         (req_valid),
    .req_ready         (req_ready),
    .req_write         ({spm_wr_req_write, spm_rd2_req_write, spm_rd1_req_write, spm_rd0_req_write}),
    .req_bank          (req_bank),
    .req_page          (req_page),
    .wr_wdata          (spm_wr_req_wdata),
    .rsp_valid         (rsp_valid),
    .back_valid        (back_valid[2:0]),
    .extra_grant       ({1'b0, bcast_rd_valid && spm_rd1_req_ready, 1'b0}),
    .reserved          (reserved_reg),
    .fire              (fire),
    .fire_slot         (fire_slot),
    .slot_ready        (slot_ready),
    .slot_halt         (slot_halt)
);

bind lmf_mau_top lmf_fetch_share_chk u_lmf_fetch_share_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .fetch_holds(bcast_rd_valid),
    .other_holds(req_valid[1])
);
