// Stop bound on every engine
bind pud_ldpc_engine pud_engine_stop_chk u_engine_stop_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_cmd_valid(s_cmd_valid),
    .s_cmd_ready(s_cmd_ready),
    .s_cmd_data (s_cmd_data),
    .s_ld_valid (s_ld_valid),
    .s_ld_ready (s_ld_ready),
    .s_ld_last  (s_ld_last),
    .m_dec_valid(m_dec_valid),
    .m_dec_ready(m_dec_ready),
    .m_dec_last (m_dec_last),
    .stat_valid (stat_valid),
    .stat_iters (stat_iters)
);
