// Control outputs of the synthesized netlist are known once reset ends
module pud_ulsch_rr_known_chk (
    input wire clk,
    input wire rst_n,
    input wire s_job_ready,
    input wire s_llr_ready,
    input wire m_cbl_valid,
    input wire idle
);

  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({s_job_ready, s_llr_ready, m_cbl_valid, idle}))
  else $error("unknown control output after reset");

endmodule

bind pud_ulsch_rr pud_ulsch_rr_known_chk u_known_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_job_ready(s_job_ready),
    .s_llr_ready(s_llr_ready),
    .m_cbl_valid(m_cbl_valid),
    .idle       (idle)
);
