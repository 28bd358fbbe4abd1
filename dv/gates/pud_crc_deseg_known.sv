// Control outputs of the synthesized netlist are known once reset ends
module pud_crc_deseg_known_chk (
    input wire clk,
    input wire rst_n,
    input wire s_dec_ready,
    input wire m_axis_tb_tvalid,
    input wire tb_done_valid,
    input wire idle
);

  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({s_dec_ready, m_axis_tb_tvalid, tb_done_valid, idle}))
  else $error("unknown control output after reset");

endmodule

bind pud_crc_deseg pud_crc_deseg_known_chk u_known_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_dec_ready     (s_dec_ready),
    .m_axis_tb_tvalid(m_axis_tb_tvalid),
    .tb_done_valid   (tb_done_valid),
    .idle            (idle)
);
