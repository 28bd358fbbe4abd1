// Control outputs of the top netlist are known in reset and after it
`include "pud_defs.vh"

module pud_top_known_chk #(
    parameter UCI_LANES = `PUD_UCI_LANES
) (
    input wire clk,
    input wire rst_n,

    input wire s_axil_awready,
    input wire s_axil_wready,
    input wire s_axil_bvalid,
    input wire [1:0] s_axil_bresp,
    input wire s_axil_arready,
    input wire s_axil_rvalid,
    input wire [1:0] s_axil_rresp,

    input wire m_axi_desc_arvalid,
    input wire [`PUD_DESC_ID_W-1:0] m_axi_desc_arid,
    input wire [7:0] m_axi_desc_arlen,
    input wire [2:0] m_axi_desc_arsize,
    input wire [1:0] m_axi_desc_arburst,
    input wire m_axi_desc_rready,

    input wire s_axis_llr_tready,

    input wire m_axi_harq_awvalid,
    input wire [`PUD_HARQ_ID_W-1:0] m_axi_harq_awid,
    input wire [7:0] m_axi_harq_awlen,
    input wire [2:0] m_axi_harq_awsize,
    input wire [1:0] m_axi_harq_awburst,
    input wire m_axi_harq_wvalid,
    input wire [`PUD_LINE_W/8-1:0] m_axi_harq_wstrb,
    input wire m_axi_harq_wlast,
    input wire m_axi_harq_bready,
    input wire m_axi_harq_arvalid,
    input wire [`PUD_HARQ_ID_W-1:0] m_axi_harq_arid,
    input wire [7:0] m_axi_harq_arlen,
    input wire [2:0] m_axi_harq_arsize,
    input wire [1:0] m_axi_harq_arburst,
    input wire m_axi_harq_rready,

    input wire m_axis_ack_tvalid,
    input wire [UCI_LANES-1:0] m_axis_ack_tkeep,
    input wire m_axis_ack_tlast,
    input wire m_axis_csi1_tvalid,
    input wire [UCI_LANES-1:0] m_axis_csi1_tkeep,
    input wire m_axis_csi1_tlast,
    input wire m_axis_csi2_tvalid,
    input wire [UCI_LANES-1:0] m_axis_csi2_tkeep,
    input wire m_axis_csi2_tlast,
    input wire m_axis_tb_tvalid,
    input wire [7:0] m_axis_tb_tkeep,
    input wire m_axis_tb_tlast,
    input wire m_axis_soft_tvalid,
    input wire m_axis_soft_tlast,

    input wire irq
);

  wire [17:0] handshakes = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_desc_arvalid,
    m_axi_desc_rready,
    s_axis_llr_tready,
    m_axi_harq_awvalid,
    m_axi_harq_wvalid,
    m_axi_harq_bready,
    m_axi_harq_arvalid,
    m_axi_harq_rready,
    m_axis_ack_tvalid,
    m_axis_csi1_tvalid,
    m_axis_csi2_tvalid,
    m_axis_tb_tvalid,
    m_axis_soft_tvalid
  };

  // The first cycle of reset still shows the unknown start state, so the
  // reset checks begin once one clock edge has passed in reset.
  logic reset_edge_reg = 1'b0;
  longint reset_cycles = 0;
  longint run_cycles = 0;

  always @(posedge clk) begin
    reset_edge_reg <= !rst_n;
    if (!rst_n && reset_edge_reg) reset_cycles <= reset_cycles + 1;
    if (rst_n === 1'b1) run_cycles <= run_cycles + 1;
  end

  // In reset
  assert property (@(posedge clk) (!rst_n && reset_edge_reg) |-> handshakes === '0 && irq === 1'b0)
  else $error("known-output check: handshake %b irq %b in reset", handshakes, irq);

  // Out of reset
  assert property (@(posedge clk) rst_n |-> !$isunknown({handshakes, irq}))
  else $error("known-output check: handshake %b irq %b after reset", handshakes, irq);

  // Channel controls while valid
  assert property (@(posedge clk) rst_n && s_axil_bvalid |-> !$isunknown(s_axil_bresp))
  else $error("known-output check: unknown s_axil_bresp");

  assert property (@(posedge clk) rst_n && s_axil_rvalid |-> !$isunknown(s_axil_rresp))
  else $error("known-output check: unknown s_axil_rresp");

  assert property (@(posedge clk) rst_n && m_axi_desc_arvalid |->
      !$isunknown({m_axi_desc_arid, m_axi_desc_arlen, m_axi_desc_arsize, m_axi_desc_arburst}))
  else $error("known-output check: unknown descriptor AR controls");

  assert property (@(posedge clk) rst_n && m_axi_harq_awvalid |->
      !$isunknown({m_axi_harq_awid, m_axi_harq_awlen, m_axi_harq_awsize, m_axi_harq_awburst}))
  else $error("known-output check: unknown HARQ AW controls");

  assert property (@(posedge clk) rst_n && m_axi_harq_wvalid |->
      !$isunknown({m_axi_harq_wstrb, m_axi_harq_wlast}))
  else $error("known-output check: unknown HARQ W controls");

  assert property (@(posedge clk) rst_n && m_axi_harq_arvalid |->
      !$isunknown({m_axi_harq_arid, m_axi_harq_arlen, m_axi_harq_arsize, m_axi_harq_arburst}))
  else $error("known-output check: unknown HARQ AR controls");

  assert property (@(posedge clk) rst_n && m_axis_ack_tvalid |->
      !$isunknown({m_axis_ack_tkeep, m_axis_ack_tlast}))
  else $error("known-output check: unknown HARQ-ACK stream controls");

  assert property (@(posedge clk) rst_n && m_axis_csi1_tvalid |->
      !$isunknown({m_axis_csi1_tkeep, m_axis_csi1_tlast}))
  else $error("known-output check: unknown CSI part 1 stream controls");

  assert property (@(posedge clk) rst_n && m_axis_csi2_tvalid |->
      !$isunknown({m_axis_csi2_tkeep, m_axis_csi2_tlast}))
  else $error("known-output check: unknown CSI part 2 stream controls");

  assert property (@(posedge clk) rst_n && m_axis_tb_tvalid |->
      !$isunknown({m_axis_tb_tkeep, m_axis_tb_tlast}))
  else $error("known-output check: unknown TB stream controls");

  assert property (@(posedge clk) rst_n && m_axis_soft_tvalid |-> !$isunknown(m_axis_soft_tlast))
  else $error("known-output check: unknown soft stream controls");

  // The run must show that the checks were reached
  final $display("known-output check: %0d cycles in reset, %0d cycles after reset", reset_cycles,
                 run_cycles);

endmodule

bind pud_top pud_top_known_chk u_known_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axil_awready    (s_axil_awready),
    .s_axil_wready     (s_axil_wready),
    .s_axil_bvalid     (s_axil_bvalid),
    .s_axil_bresp      (s_axil_bresp),
    .s_axil_arready    (s_axil_arready),
    .s_axil_rvalid     (s_axil_rvalid),
    .s_axil_rresp      (s_axil_rresp),
    .m_axi_desc_arvalid(m_axi_desc_arvalid),
    .m_axi_desc_arid   (m_axi_desc_arid),
    .m_axi_desc_arlen  (m_axi_desc_arlen),
    .m_axi_desc_arsize (m_axi_desc_arsize),
    .m_axi_desc_arburst(m_axi_desc_arburst),
    .m_axi_desc_rready (m_axi_desc_rready),
    .s_axis_llr_tready (s_axis_llr_tready),
    .m_axi_harq_awvalid(m_axi_harq_awvalid),
    .m_axi_harq_awid   (m_axi_harq_awid),
    .m_axi_harq_awlen  (m_axi_harq_awlen),
    .m_axi_harq_awsize (m_axi_harq_awsize),
    .m_axi_harq_awburst(m_axi_harq_awburst),
    .m_axi_harq_wvalid (m_axi_harq_wvalid),
    .m_axi_harq_wstrb  (m_axi_harq_wstrb),
    .m_axi_harq_wlast  (m_axi_harq_wlast),
    .m_axi_harq_bready (m_axi_harq_bready),
    .m_axi_harq_arvalid(m_axi_harq_arvalid),
    .m_axi_harq_arid   (m_axi_harq_arid),
    .m_axi_harq_arlen  (m_axi_harq_arlen),
    .m_axi_harq_arsize (m_axi_harq_arsize),
    .m_axi_harq_arburst(m_axi_harq_arburst),
    .m_axi_harq_rready (m_axi_harq_rready),
    .m_axis_ack_tvalid (m_axis_ack_tvalid),
    .m_axis_ack_tkeep  (m_axis_ack_tkeep),
    .m_axis_ack_tlast  (m_axis_ack_tlast),
    .m_axis_csi1_tvalid(m_axis_csi1_tvalid),
    .m_axis_csi1_tkeep (m_axis_csi1_tkeep),
    .m_axis_csi1_tlast (m_axis_csi1_tlast),
    .m_axis_csi2_tvalid(m_axis_csi2_tvalid),
    .m_axis_csi2_tkeep (m_axis_csi2_tkeep),
    .m_axis_csi2_tlast (m_axis_csi2_tlast),
    .m_axis_tb_tvalid  (m_axis_tb_tvalid),
    .m_axis_tb_tkeep   (m_axis_tb_tkeep),
    .m_axis_tb_tlast   (m_axis_tb_tlast),
    .m_axis_soft_tvalid(m_axis_soft_tvalid),
    .m_axis_soft_tlast (m_axis_soft_tlast),
    .irq               (irq)
);
