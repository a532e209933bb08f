bind lmf_key_twid lmf_key_twid_chk u_lmf_key_twid_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .tw_req_valid    (tw_req_valid),
    .tw_req_ready    (tw_req_ready),
    .tw_rsp_valid    (tw_rsp_valid),
    .tw_release_valid(tw_release_valid),
    .tw_release_slot (tw_release_slot),
    .binds0          (binds_reg[0]),
    .binds1          (binds_reg[1]),
    .attach          (attach),
    .req_held        (req_valid_reg),
    .decide          (decide),
    .write           ({g_slot[1].write, g_slot[0].write}),
    .read            ({g_slot[1].read, g_slot[0].read}),
    .state0          (state_reg[0]),
    .state1          (state_reg[1]),
    .live            (live_reg)
);
