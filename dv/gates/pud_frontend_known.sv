// Control outputs of the synthesized netlist are known once reset ends
module pud_frontend_known_chk (
    input wire clk,
    input wire rst_n,
    input wire fetch_issued,
    input wire idle,
    input wire m_axi_desc_arvalid,
    input wire m_axi_desc_rready,
    input wire m_ijob_valid,
    input wire m_srec_valid,
    input wire m_ujob_ack_valid,
    input wire m_ujob_csi1_valid,
    input wire m_ujob_csi2_valid,
    input wire m_ljob_valid,
    input wire m_hblk_valid,
    input wire m_ecmd_valid,
    input wire job_valid,
    input wire desc_stray,
    input wire desc_axi_err,
    input wire urgent_valid,
    input wire m_rcmd_valid,
    input wire m_rblk_valid
);

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        fetch_issued,
        idle,
        m_axi_desc_arvalid,
        m_axi_desc_rready,
        m_ijob_valid,
        m_srec_valid,
        m_ujob_ack_valid,
        m_ujob_csi1_valid,
        m_ujob_csi2_valid,
        m_ljob_valid,
        m_hblk_valid,
        m_ecmd_valid,
        job_valid,
        desc_stray,
        desc_axi_err,
        urgent_valid,
        m_rcmd_valid,
        m_rblk_valid
      }
  ))
  else $error("unknown control output after reset");

endmodule

bind pud_frontend pud_frontend_known_chk u_known_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .fetch_issued      (fetch_issued),
    .idle              (idle),
    .m_axi_desc_arvalid(m_axi_desc_arvalid),
    .m_axi_desc_rready (m_axi_desc_rready),
    .m_ijob_valid      (m_ijob_valid),
    .m_srec_valid      (m_srec_valid),
    .m_ujob_ack_valid  (m_ujob_ack_valid),
    .m_ujob_csi1_valid (m_ujob_csi1_valid),
    .m_ujob_csi2_valid (m_ujob_csi2_valid),
    .m_ljob_valid      (m_ljob_valid),
    .m_hblk_valid      (m_hblk_valid),
    .m_ecmd_valid      (m_ecmd_valid),
    .job_valid         (job_valid),
    .desc_stray        (desc_stray),
    .desc_axi_err      (desc_axi_err),
    .urgent_valid      (urgent_valid),
    .m_rcmd_valid      (m_rcmd_valid),
    .m_rblk_valid      (m_rblk_valid)
);
