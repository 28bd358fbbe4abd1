// Checkers on the engine and its shift networks
// The APP, row-queue and address-copy points sit inside the engine's submodules and are
// reached by name. Bits 14:8 of a control word are its column and bits 24:20 its write slot.
bind pud_ldpc_engine pud_engine_chk #(
    .Z_LANES(Z_LANES)
) u_engine_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_cmd_valid (s_cmd_valid),
    .s_cmd_ready (s_cmd_ready),
    .s_cmd_data  (s_cmd_data),
    .s_ld_valid  (s_ld_valid),
    .s_ld_ready  (s_ld_ready),
    .s_ld_data   (s_ld_data),
    .s_ld_last   (s_ld_last),
    .m_dec_valid (m_dec_valid),
    .m_dec_ready (m_dec_ready),
    .m_dec_data  (m_dec_data),
    .m_dec_last  (m_dec_last),
    .m_dec_hdr   (m_dec_hdr),
    .stat_valid  (stat_valid),
    .quiesce     (quiesce),
    .state       (state_reg),
    .app_wr_en   (u_write.app_wr_en),
    .app_wr_addr (u_write.app_wr_addr),
    .app_wr_data (u_write.app_wr_data),
    .reread_valid(u_write.s1_valid),
    .reread_col  (u_write.s1_col),
    .reread_value(u_write.s1_base),
    .reread_sum  (u_write.s1_sum),
    .read_valid  (u_read.ctl_reg[1][0]),
    .read_col    (r1_col),
    .read_value  (r1_app),
    .fwd_near    (u_write.s2_valid_reg && u_write.s2_col_reg == u_write.s1_col),
    .fwd_far     (u_write.s3_valid_reg && u_write.s3_col_reg == u_write.s1_col),
    .flush       (flush),
    .row_level   (u_cnu.newq_level_reg),
    .cmd         (cmd_reg),
    .app_rd_addr   (u_read.app_rd_addr_reg),
    .read_col_r0   (u_read.ctl_reg[0][14:8]),
    .reread_addr   (u_write.reread_addr_reg),
    .reread_col_w2 (u_write.w_col_reg[2]),
    .copy_rd_valid (copy_rd_valid),
    .copy_rd_col   (copy_rd_col),
    .out_load      (out_load_reg),
    .out_load_copy (out_load_copy_reg),
    .load_addr     (load_addr_reg),
    .load_count    (load_count_reg),
    .clear_copies  (u_chbuf.acc_clear_reg),
    .fwd_near_copies(u_write.fwd_near_reg),
    .fwd_far_copies(u_write.fwd_far_reg),
    .line_left     (u_chbuf.line_left_reg),
    .line_index    (u_chbuf.index_reg),
    .queue_rd_addr (u_cnu.wq_addr_reg),
    .queue_rd_sum  (u_cnu.wq_base_reg + {1'b0, u_cnu.wv_j_reg}),
    .queue_wr_valid(u_read.ctl_reg[6][0]),
    .queue_wr_addr (u_cnu.queue_wr_addr_reg),
    .queue_wr_sum  (u_cnu.rq_base_reg + {1'b0, u_read.ctl_reg[6][24:20]})
);

bind pud_shift pud_shift_chk #(
    .LANES (LANES),
    .WIDTH (WIDTH),
    .CTRL_W(CTRL_W)
) u_shift_chk (
    .clk     (clk),
    .zc      (zc),
    .s       (s),
    .in_data (in_data),
    .out_data(out_data)
);
