// Release 1.0 top under the present port list, for the trace comparison
`include "pud_defs.vh"

module pud_top #(
    parameter ENGINES   = `PUD_ENGINES,
    parameter LLR_LANES = `PUD_LLR_LANES,
    parameter Z_LANES   = `PUD_Z_LANES,
    parameter UCI_LANES = `PUD_UCI_LANES
) (
    input wire clk,
    input wire rst_n,

    // Registers
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [11:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [11:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    // Descriptor ring reads
    output wire                        m_axi_desc_arvalid,
    input  wire                        m_axi_desc_arready,
    output wire [  `PUD_DESC_ID_W-1:0] m_axi_desc_arid,
    output wire [     `PUD_ADDR_W-1:0] m_axi_desc_araddr,
    output wire [                 7:0] m_axi_desc_arlen,
    output wire [                 2:0] m_axi_desc_arsize,
    output wire [                 1:0] m_axi_desc_arburst,
    input  wire                        m_axi_desc_rvalid,
    output wire                        m_axi_desc_rready,
    input  wire [  `PUD_DESC_ID_W-1:0] m_axi_desc_rid,
    input  wire [`PUD_DESC_DATA_W-1:0] m_axi_desc_rdata,
    input  wire [                 1:0] m_axi_desc_rresp,
    input  wire                        m_axi_desc_rlast,

    // LLR stream
    input  wire                            s_axis_llr_tvalid,
    output wire                            s_axis_llr_tready,
    input  wire [LLR_LANES*`PUD_LLR_W-1:0] s_axis_llr_tdata,
    input  wire [           LLR_LANES-1:0] s_axis_llr_tkeep,
    input  wire [     `PUD_LLR_USER_W-1:0] s_axis_llr_tuser,
    input  wire                            s_axis_llr_tlast,

    // HARQ soft buffer
    output wire                      m_axi_harq_awvalid,
    input  wire                      m_axi_harq_awready,
    output wire [`PUD_HARQ_ID_W-1:0] m_axi_harq_awid,
    output wire [   `PUD_ADDR_W-1:0] m_axi_harq_awaddr,
    output wire [               7:0] m_axi_harq_awlen,
    output wire [               2:0] m_axi_harq_awsize,
    output wire [               1:0] m_axi_harq_awburst,
    output wire                      m_axi_harq_wvalid,
    input  wire                      m_axi_harq_wready,
    output wire [   `PUD_LINE_W-1:0] m_axi_harq_wdata,
    output wire [ `PUD_LINE_W/8-1:0] m_axi_harq_wstrb,
    output wire                      m_axi_harq_wlast,
    input  wire                      m_axi_harq_bvalid,
    output wire                      m_axi_harq_bready,
    input  wire [`PUD_HARQ_ID_W-1:0] m_axi_harq_bid,
    input  wire [               1:0] m_axi_harq_bresp,
    output wire                      m_axi_harq_arvalid,
    input  wire                      m_axi_harq_arready,
    output wire [`PUD_HARQ_ID_W-1:0] m_axi_harq_arid,
    output wire [   `PUD_ADDR_W-1:0] m_axi_harq_araddr,
    output wire [               7:0] m_axi_harq_arlen,
    output wire [               2:0] m_axi_harq_arsize,
    output wire [               1:0] m_axi_harq_arburst,
    input  wire                      m_axi_harq_rvalid,
    output wire                      m_axi_harq_rready,
    input  wire [`PUD_HARQ_ID_W-1:0] m_axi_harq_rid,
    input  wire [   `PUD_LINE_W-1:0] m_axi_harq_rdata,
    input  wire [               1:0] m_axi_harq_rresp,
    input  wire                      m_axi_harq_rlast,

    // HARQ-ACK soft values
    output wire                            m_axis_ack_tvalid,
    input  wire                            m_axis_ack_tready,
    output wire [UCI_LANES*`PUD_LLR_W-1:0] m_axis_ack_tdata,
    output wire [           UCI_LANES-1:0] m_axis_ack_tkeep,
    output wire [     `PUD_UCI_USER_W-1:0] m_axis_ack_tuser,
    output wire                            m_axis_ack_tlast,

    // CSI part 1 soft values
    output wire                            m_axis_csi1_tvalid,
    input  wire                            m_axis_csi1_tready,
    output wire [UCI_LANES*`PUD_LLR_W-1:0] m_axis_csi1_tdata,
    output wire [           UCI_LANES-1:0] m_axis_csi1_tkeep,
    output wire [     `PUD_UCI_USER_W-1:0] m_axis_csi1_tuser,
    output wire                            m_axis_csi1_tlast,

    // CSI part 2 soft values
    output wire                            m_axis_csi2_tvalid,
    input  wire                            m_axis_csi2_tready,
    output wire [UCI_LANES*`PUD_LLR_W-1:0] m_axis_csi2_tdata,
    output wire [           UCI_LANES-1:0] m_axis_csi2_tkeep,
    output wire [     `PUD_UCI_USER_W-1:0] m_axis_csi2_tuser,
    output wire                            m_axis_csi2_tlast,

    // Transport blocks
    output wire                      m_axis_tb_tvalid,
    input  wire                      m_axis_tb_tready,
    output wire [              63:0] m_axis_tb_tdata,
    output wire [               7:0] m_axis_tb_tkeep,
    output wire [`PUD_TB_USER_W-1:0] m_axis_tb_tuser,
    output wire                      m_axis_tb_tlast,
    output wire                      m_axis_tb_tid,

    // Soft output stream, which the release has not
    output wire                         m_axis_soft_tvalid,
    input  wire                         m_axis_soft_tready,
    output wire [                255:0] m_axis_soft_tdata,
    output wire [                 25:0] m_axis_soft_tuser,
    output wire                         m_axis_soft_tlast,

    output wire irq
);

  assign m_axis_soft_tvalid = 1'b0;
  assign m_axis_soft_tdata  = '0;
  assign m_axis_soft_tuser  = '0;
  assign m_axis_soft_tlast  = 1'b0;
  assign m_axis_tb_tid      = 1'b0;

  pud_top_release #(
      .ENGINES  (ENGINES),
      .LLR_LANES(LLR_LANES),
      .Z_LANES  (Z_LANES),
      .UCI_LANES(UCI_LANES)
  ) u_release (.*);

endmodule
