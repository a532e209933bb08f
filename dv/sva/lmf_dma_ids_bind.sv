bind lmf_dma_ids lmf_dma_ids_chk u_lmf_dma_ids_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .free_any     (free_any),
    .alloc_valid  (alloc_valid),
    .alloc_to_free(!busy_reg[lowest]),
    .r_valid      (r_valid),
    .r_busy       (busy_reg[r_id]),
    .r_beat       (beat_reg[r_id]),
    .r_beats      (beats_reg[r_id]),
    .b_valid      (b_valid),
    .b_busy       (busy_reg[b_id]),
    .b_bursts     (bursts_reg[b_id])
);
