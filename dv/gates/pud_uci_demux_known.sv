// Control outputs of the synthesized netlist are known once reset ends
module pud_uci_demux_known_chk (
    input wire clk,
    input wire rst_n,
    input wire s_plan_ready,
    input wire s_djob_ready,
    input wire credit_ok,
    input wire m_ack_valid,
    input wire m_csi1_valid,
    input wire m_csi2_valid,
    input wire m_ulsch_valid,
    input wire idle
);

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        s_plan_ready,
        s_djob_ready,
        credit_ok,
        m_ack_valid,
        m_csi1_valid,
        m_csi2_valid,
        m_ulsch_valid,
        idle
      }
  ))
  else $error("unknown control output after reset");

endmodule

bind pud_uci_demux pud_uci_demux_known_chk u_known_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_plan_ready (s_plan_ready),
    .s_djob_ready (s_djob_ready),
    .credit_ok    (credit_ok),
    .m_ack_valid  (m_ack_valid),
    .m_csi1_valid (m_csi1_valid),
    .m_csi2_valid (m_csi2_valid),
    .m_ulsch_valid(m_ulsch_valid),
    .idle         (idle)
);
