// Control outputs of the synthesized netlist are known once reset ends
module pud_harq_known_chk (
    input wire clk,
    input wire rst_n,
    input wire s_blk_ready,
    input wire s_cbl_ready,
    input wire m_ld_valid,
    input wire m_axi_harq_awvalid,
    input wire m_axi_harq_wvalid,
    input wire m_axi_harq_bready,
    input wire m_axi_harq_arvalid,
    input wire m_axi_harq_rready,
    input wire err_valid,
    input wire stray_valid,
    input wire idle
);

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        s_blk_ready,
        s_cbl_ready,
        m_ld_valid,
        m_axi_harq_awvalid,
        m_axi_harq_wvalid,
        m_axi_harq_bready,
        m_axi_harq_arvalid,
        m_axi_harq_rready,
        err_valid,
        stray_valid,
        idle
      }
  ))
  else $error("unknown control output after reset");

endmodule

bind pud_harq pud_harq_known_chk u_known_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_blk_ready       (s_blk_ready),
    .s_cbl_ready       (s_cbl_ready),
    .m_ld_valid        (m_ld_valid),
    .m_axi_harq_awvalid(m_axi_harq_awvalid),
    .m_axi_harq_wvalid (m_axi_harq_wvalid),
    .m_axi_harq_bready (m_axi_harq_bready),
    .m_axi_harq_arvalid(m_axi_harq_arvalid),
    .m_axi_harq_rready (m_axi_harq_rready),
    .err_valid         (err_valid),
    .stray_valid       (stray_valid),
    .idle              (idle)
);
