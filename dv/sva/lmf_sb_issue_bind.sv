bind lmf_sb_issue lmf_sb_issue_chk u_lmf_sb_issue_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .take           (take),
    .pick           (pick),
    .retry          (retry),
    .ready          (ready),
    .choice         (choice),
    .offer_slot_reg (offer_slot_reg),
    .offer_valid_reg(offer_valid_reg)
);
