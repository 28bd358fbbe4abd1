// Control outputs of the synthesized netlist are known once reset ends
module pud_cb_sched_known_chk #(
    parameter ENGINES = 2
) (
    input wire clk,
    input wire rst_n,
    input wire s_ecmd_ready,
    input wire s_ld_ready,
    input wire [ENGINES-1:0] m_cmd_valid,
    input wire [ENGINES-1:0] m_ld_valid,
    input wire [ENGINES-1:0] s_dec_ready,
    input wire m_dec_valid,
    input wire blk_valid,
    input wire [ENGINES-1:0] s_soft_ready,
    input wire m_axis_soft_tvalid,
    input wire soft_done_valid,
    input wire soft_sent,
    input wire s_rcmd_ready,
    input wire m_pbit_valid,
    input wire m_lord_valid,
    input wire park_valid,
    input wire resume_valid,
    input wire urgent_pending,
    input wire idle
);

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_ecmd_ready, s_ld_ready, m_cmd_valid, m_ld_valid, s_dec_ready, m_dec_valid, blk_valid,
       s_soft_ready, m_axis_soft_tvalid, soft_done_valid, soft_sent, s_rcmd_ready, m_pbit_valid,
       m_lord_valid, park_valid, resume_valid, urgent_pending, idle}
  ))
  else $error("unknown control output after reset");

endmodule

bind pud_cb_sched pud_cb_sched_known_chk u_known_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_ecmd_ready(s_ecmd_ready),
    .s_ld_ready  (s_ld_ready),
    .m_cmd_valid (m_cmd_valid),
    .m_ld_valid  (m_ld_valid),
    .s_dec_ready (s_dec_ready),
    .m_dec_valid (m_dec_valid),
    .blk_valid   (blk_valid),
    .s_soft_ready(s_soft_ready),
    .m_axis_soft_tvalid(m_axis_soft_tvalid),
    .soft_done_valid(soft_done_valid),
    .soft_sent   (soft_sent),
    .s_rcmd_ready(s_rcmd_ready),
    .m_pbit_valid(m_pbit_valid),
    .m_lord_valid(m_lord_valid),
    .park_valid  (park_valid),
    .resume_valid(resume_valid),
    .urgent_pending(urgent_pending),
    .idle        (idle)
);
