// Checkers on the ingest and the UCI demultiplexer
bind pud_ingest pud_ingest_chk #(
    .LLR_LANES(LLR_LANES)
) u_ingest_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .tvalid          (s_axis_llr_tvalid),
    .tready          (s_axis_llr_tready),
    .credit_take     (credit_take),
    .credit_ok       (credit_ok),
    .beat_valid      (m_beat_valid),
    .beat_cnt        (m_beat_cnt),
    .beat_data       (m_beat_data),
    .beat_scr        (m_beat_scr),
    .srec_take       (s_srec_valid && s_srec_ready),
    .srec_nllr       (s_srec_data[16:0]),
    .state_push      (state_push),
    .state_push_ready(state_push_ready),
    .err_valid       (err_valid),
    .err_flags       (err_flags),
    .close_valid     (close_valid),
    .plan_valid      (m_plan_valid),
    .plan_ready      (m_plan_ready),
    .djob_valid      (m_djob_valid),
    .djob_ready      (m_djob_ready),
    .sym_left_zero   (sym_left_reg == 0),
    .sym_start       (at_sym_start_reg),
    .sym_start_copy  (gen_start_reg)
);

bind pud_uci_route pud_uci_demux_chk #(
    .LLR_LANES  (LLR_LANES),
    .CLASS_DEPTH(CLASS_DEPTH)
) u_uci_demux_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_beat_valid   (s_beat_valid),
    .s_beat_cnt     (s_beat_cnt),
    .beat_ready     (beat_ready),
    .lane_pop       (lane_pop),
    .beat_head_cnt  (beat_head[L*W+L+:CNT_W]),
    .beat_head_flags(beat_head[BEAT_W-1-:3]),
    .lane_cnt       (lane_cnt),
    .lane_flags     ({lane_job_last, lane_job_first, lane_sym_first}),
    .p_valid        (p_valid_reg),
    .p_ack          (p_ack_reg),
    .p_csi1         (p_csi1_reg),
    .p_csi2         (p_csi2_reg),
    .p_ulsch        (p_ulsch_reg),
    .p_zero         (p_zero_reg),
    .p_data         (p_data_reg),
    .p_scr          (p_scr_reg),
    .groups         ({ulsch_group[GROUP_W-2:L*W+L], {L{1'b0}}, ulsch_group[L*W-1:0],
                      csi2_group[GROUP_W-2:0], csi1_group[GROUP_W-2:0], ack_group[GROUP_W-2:0]}),
    .push           (push),
    .push_ready     (push_ready),
    .out_valid      (out_valid),
    .out_ready      (out_ready),
    .out_cnt        ({m_ulsch_cnt, m_csi2_cnt, m_csi1_cnt, m_ack_cnt}),
    .idle           (idle)
);

bind pud_uci_demux pud_stream_chk #(
    .WIDTH(LLR_LANES * 9 + CNT_W + 1),
    .NAME ("pud_uci_demux ack")
) u_ack_stream_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(m_ack_valid),
    .ready(m_ack_ready),
    .data ({m_ack_last, m_ack_cnt, m_ack_scr, m_ack_data})
);

bind pud_uci_demux pud_stream_chk #(
    .WIDTH(LLR_LANES * 8 + CNT_W + 1),
    .NAME ("pud_uci_demux ulsch")
) u_ulsch_stream_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(m_ulsch_valid),
    .ready(m_ulsch_ready),
    .data ({m_ulsch_last, m_ulsch_cnt, m_ulsch_data})
);

bind pud_ingest pud_room_chk #(
    .NAME("pud_ingest symbol queue")
) u_sym_room_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .room       (sym_room_reg),
    .queue_ready(sym_queue_ready)
);

bind pud_uci_demux pud_room_chk #(
    .NAME("pud_uci_demux plan queue")
) u_plan_room_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .room       (plan_room_reg),
    .queue_ready(plan_push_ready)
);

bind pud_uci_demux pud_uci_pace_chk #(
    .ALLOW_W  (ALLOW_W),
    .ALLOW_MAX(LANE_DEPTH + BEAT_LEAD)
) u_pace_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .allow      (allow_reg),
    .credit_take(credit_take),
    .lane_made  (lane_made)
);
