bind lmf_word_fetch lmf_word_fetch_chk u_lmf_word_fetch_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (start),
    .busy       (busy),
    .xlt_valid  (xlt_valid),
    .xlt_ready  (xlt_ready),
    .xlt_block  (xlt_block),
    .xlt_answer (xlt_answer),
    .rd_want    (rd_want),
    .rd_valid   (rd_valid),
    .rd_ready   (rd_ready),
    .rd_addr    ({rd_page, rd_bank}),
    .done       (done),
    .xlt_failed (xlt_failed),
    .poison     (poison),
    .residue_bad(residue_bad)
);
