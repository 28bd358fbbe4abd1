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
    .m_soft_valid(m_soft_valid),
    .m_soft_ready(m_soft_ready),
    .m_soft_last(m_soft_last),
    .stat_valid (stat_valid),
    .stat_iters (stat_iters),
    .load_done  (load_done)
);

// Stop decision on every engine's stop unit
// The bind sits on the engine, because the orders of the streams are counted
// against ITER_LIMIT and the decisions against the block's cap.
bind pud_ldpc_engine pud_ldpc_stop_chk u_stop_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .load_done     (load_done),
    .kb            (kb),
    .iter_limit    (iter_limit),
    .iter_cap      (iter_cap),
    .backstop      (u_stop.backstop),
    .min_iter      (u_stop.min_iter),
    .time_now      (time_now),
    .backstop_time (backstop_time),
    .es_syn        (u_stop.es_syn),
    .es_crc        (u_stop.es_crc),
    .window_opening(window_opening),
    .r5_layer_done (r5_layer_done),
    .r5_par        (r5_par),
    .parity_fail   (parity_fail),
    .s1_valid      (s1_valid),
    .s1_flipped    (s1_valid && (|s1_flip_groups)),
    .s1_iter_end   (s1_iter_end),
    .s1_iter       (s1_iter),
    .close_valid   (close_valid),
    .close_par     (close_par),
    .crc_pass      (u_stop.crc_pass),
    .crc_busy      (u_stop.crc_run_reg || u_stop.crc_col_valid || u_stop.u_crc.fold_valid_reg),
    .stop          (stop),
    .stop_code     (stop_code),
    .stop_iters    (stop_iters)
);

// Governor fields on every engine
bind pud_ldpc_engine pud_engine_gov_chk u_engine_gov_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .state      (state_reg),
    .cmd        (cmd_reg),
    .time_now   (time_now),
    .m_dec_valid(m_dec_valid),
    .m_dec_ready(m_dec_ready),
    .m_dec_last (m_dec_last),
    .m_dec_hdr  (m_dec_hdr)
);
