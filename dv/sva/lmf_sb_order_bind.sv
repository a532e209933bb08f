bind lmf_sb_order lmf_sb_order_chk u_lmf_sb_order_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .slot_valid(slot_valid),
    .slot_ctx  (slot_ctx),
    .older_reg (older_reg),
    .dep_reg   (dep_reg)
);
