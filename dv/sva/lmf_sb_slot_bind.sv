bind lmf_sb_slot lmf_sb_slot_chk u_lmf_sb_slot_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .valid_reg (valid_reg),
    .phase_reg (phase_reg),
    .rsv_reg   (rsv_reg),
    .tried_reg (tried_reg),
    .writes_reg(writes_reg),
    .port_reg  (port_reg),
    .alloc     (alloc),
    .bind_ok   (bind_ok),
    .bind_fail (bind_fail),
    .pick      (pick),
    .launch    (launch),
    .cpl_hit   (cpl_hit),
    .rsv_ask   (rsv_ask),
    .rsv_answer(rsv_answer),
    .retire    (retire)
);
