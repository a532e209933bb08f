bind lmf_skid lmf_skid_chk #(
    .WIDTH(WIDTH)
) u_lmf_skid_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data)
);
