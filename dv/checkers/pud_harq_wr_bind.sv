// Held-work checks on the HARQ write issue
bind pud_harq_wr pud_harq_wr_chk #(
    .BURST_W  (BURST_W),
    .WQ_DEPTH (WQ_DEPTH),
    .CMD_DEPTH(CMD_DEPTH),
    .CP_DEPTH (CP_DEPTH)
) u_harq_wr_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .wl_push   (wl_push),
    .wl_free   (wl_free),
    .cmd_push  (cmd_push),
    .cmd_beats (cmd_beats),
    .cmd_copy  (cmd_copy),
    .cmd_free  (cmd_free),
    .cp_push   (cp_push),
    .cp_free   (cp_free),
    .pinned    (pinned),
    .busy      (busy),
    .pending   (pending),
    .cmd_valid (cmd_valid),
    .wq_valid  (wq_valid),
    .comp_valid(comp_valid)
);
