// Checkers of the UCI rate recovery
`include "pud_defs.vh"

bind pud_uci_rr pud_uci_rr_chk #(
    .LLR_LANES(LLR_LANES),
    .UCI_LANES(UCI_LANES),
    .CNT_W    (CNT_W)
) u_uci_rr_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_job_valid  (s_job_valid),
    .s_job_ready  (s_job_ready),
    .s_llr_valid  (s_llr_valid),
    .s_llr_ready  (s_llr_ready),
    .s_llr_data   (s_llr_data),
    .s_llr_cnt    (s_llr_cnt),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tkeep (m_axis_tkeep),
    .m_axis_tuser (m_axis_tuser),
    .m_axis_tlast (m_axis_tlast),
    .done_valid   (done_valid),
    .quiesce      (quiesce),
    .idle         (idle)
);

bind pud_uci_rr pud_stream_chk #(
    .WIDTH(`PUD_UJOB_W),
    .NAME ("uci_rr job")
) u_job_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(s_job_valid),
    .ready(s_job_ready),
    .data (s_job_data)
);

bind pud_uci_rr pud_stream_chk #(
    .WIDTH(LLR_LANES * `PUD_LLR_W + LLR_LANES + CNT_W + 1),
    .NAME ("uci_rr llr")
) u_llr_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(s_llr_valid),
    .ready(s_llr_ready),
    .data ({s_llr_data, s_llr_scr, s_llr_cnt, s_llr_last})
);

bind pud_uci_rr pud_stream_chk #(
    .WIDTH(UCI_LANES * `PUD_LLR_W + UCI_LANES + `PUD_UCI_USER_W + 1),
    .NAME ("uci_rr out")
) u_out_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(m_axis_tvalid),
    .ready(m_axis_tready),
    .data ({m_axis_tdata, m_axis_tkeep, m_axis_tuser, m_axis_tlast})
);

bind pud_uci_rr_tri pud_uci_rr_tri_chk #(
    .LLR_LANES(LLR_LANES)
) u_tri_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .wr_lane    (wr_lane),
    .wr_row     (wr_row),
    .wr_col     (wr_col),
    .wr_buf     (wr_buf),
    .wr_bank_low(wr_bank_low),
    .buf_busy   (buf_busy_reg),
    .running    (running),
    .restart    (restart_reg),
    .t          (t_reg),
    .ie         (ie_reg),
    .ce         (ce_reg),
    .e          (e_reg),
    .col        (col_reg),
    .pos        (pos_reg),
    .ends       (end_now),
    .chunk      (do_chunk),
    .avail_first(avail_first),
    .seg_done   (seg_done_now),
    .limit_cols (limit_cols)
);

bind pud_uci_rr_flush pud_uci_rr_flush_chk u_flush_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .desc_push (desc2_valid_reg),
    .desc_ready(desc_ready),
    .flush_a   (flush_a),
    .flush_b   (flush_b),
    .group_done(group_done),
    .top_row   (fl_top),
    .head_valid(desc_valid),
    .loaded    (fl_loaded_reg),
    .group     (fl_group),
    .t         (fl_t),
    .ie        (fl_ie),
    .ce        (fl_ce),
    .row_a     (row_a_reg),
    .end_a     (end_a_reg),
    .end_b     (end_b_reg)
);

bind pud_uci_rr_seg pud_uci_rr_seg_chk u_seg_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .lane_valid (lane_valid),
    .lane_bank  (lane_bank),
    .lane_half  (lane_half),
    .lane_addr  (lane_addr),
    .st3_write  (st3_valid_reg[0] != 0 || st3_valid_reg[1] != 0),
    .st3_buf    (st3_buf_reg),
    .full       (full_reg),
    .seg_finish (seg_finish),
    .readq_ready(rdq_ready),
    .beat_push     (rd2_valid_reg),
    .beat_ready    (beat_ready),
    .runs_in       (st1_valid_reg != 2'b00 || sty_valid_reg != 2'b00),
    .seg_valid     (s_seg_valid),
    .seg_data      (s_seg_data),
    .nlog2         (seg_nlog2),
    .rm_type       (seg_rm_type),
    .n_mask        (n_mask),
    .puncture_shift(puncture_shift),
    .block_log     (block_log)
);

bind pud_uci_rr_fold pud_uci_rr_fold_chk u_fold_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .result_load (result_load_reg),
    .result_ready(result_ready)
);
