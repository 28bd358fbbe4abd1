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
    .stat_iters (stat_iters),
    .load_done  (load_done)
);

// Stop decision on every stop unit
bind pud_ldpc_stop pud_ldpc_stop_chk u_stop_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .load_done     (load_done),
    .kb            (kb),
    .iter_limit    (iter_limit),
    .es_syn        (es_syn),
    .es_crc        (es_crc),
    .window_opening(window_opening),
    .r5_layer_done (r5_layer_done),
    .r5_par        (r5_par),
    .parity_fail   (parity_fail),
    .s1_valid      (s1_valid),
    .s1_flipped    (s1_flipped),
    .s1_iter_end   (s1_iter_end),
    .s1_iter       (s1_iter),
    .close_valid   (close_valid),
    .close_par     (close_par),
    .crc_pass      (crc_pass),
    .crc_busy      (crc_run_reg || crc_col_valid || u_crc.fold_valid_reg),
    .stop          (stop),
    .stop_code     (stop_code),
    .stop_iters    (stop_iters)
);
