// Control outputs of the engine netlist are known once reset ends
`include "pud_defs.vh"

module pud_engine_known_chk (
    input wire clk,
    input wire rst_n,
    input wire s_cmd_ready,
    input wire s_ld_ready,
    input wire m_dec_valid,
    input wire m_dec_last,
    input wire m_soft_valid,
    input wire m_soft_last,
    input wire idle,
    input wire stat_valid,
    input wire [`PUD_ETA_W-1:0] start_eta
);

  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({s_cmd_ready, s_ld_ready, m_dec_valid, idle, stat_valid}))
  else $error("unknown control output after reset");

  // the scheduler places governed blocks by the start estimate
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(start_eta))
  else $error("unknown start estimate after reset");

  assert property (@(posedge clk) disable iff (!rst_n) m_dec_valid |-> !$isunknown(m_dec_last))
  else $error("unknown m_dec_last while valid");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_soft_valid))
  else $error("unknown m_soft_valid after reset");

  assert property (@(posedge clk) disable iff (!rst_n) m_soft_valid |-> !$isunknown(m_soft_last))
  else $error("unknown m_soft_last while valid");

endmodule

bind pud_ldpc_engine pud_engine_known_chk u_known_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_cmd_ready(s_cmd_ready),
    .s_ld_ready (s_ld_ready),
    .m_dec_valid(m_dec_valid),
    .m_dec_last (m_dec_last),
    .m_soft_valid(m_soft_valid),
    .m_soft_last(m_soft_last),
    .idle       (idle),
    .stat_valid (stat_valid),
    .start_eta  (start_eta)
);
