// Checkers on the shared primitives
bind pud_fifo pud_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .LEVEL_W(LEVEL_W)
) u_fifo_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .level  (level)
);

bind pud_fifo pud_stream_chk #(
    .WIDTH(WIDTH),
    .NAME ("pud_fifo output")
) u_fifo_out_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(m_valid),
    .ready(m_ready),
    .data (m_data)
);

bind pud_skid pud_stream_chk #(
    .WIDTH(WIDTH),
    .NAME ("pud_skid output")
) u_skid_out_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(m_valid),
    .ready(m_ready),
    .data (m_data)
);
