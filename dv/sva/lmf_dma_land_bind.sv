bind lmf_dma_land lmf_dma_land_chk #(
    .ROWS   (ROWS),
    .IN_RAM (ROWS * LANES * `LMF_LANE_W > 4096),
    .COUNT_W(COUNT_W)
) u_lmf_dma_land_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .s_valid   (s_valid),
    .stage_free(stage_free),
    .m_valid   (m_valid),
    .m_ready   (m_ready),
    .count     (count)
);
