// Reset of the top from unknown state, with idle and random known inputs
`include "pud_defs.vh"

module tb_top_reset;

  localparam LLR_LANES = `PUD_LLR_LANES;
  localparam UCI_LANES = `PUD_UCI_LANES;
  localparam REG_ID = 12'h000;
  localparam ID_VALUE = 32'h5055_4401;
  localparam RESET_CYCLES = 8;
  localparam IDLE_CYCLES = 200;
  localparam RANDOM_CYCLES = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  int seed = 1;
  int errors = 0;
  bit random_inputs = 1'b0;

  // Registers
  logic s_axil_awvalid = 1'b0;
  wire s_axil_awready;
  logic [11:0] s_axil_awaddr = '0;
  logic s_axil_wvalid = 1'b0;
  wire s_axil_wready;
  logic [31:0] s_axil_wdata = '0;
  wire s_axil_bvalid;
  logic s_axil_bready = 1'b0;
  wire [1:0] s_axil_bresp;
  logic s_axil_arvalid = 1'b0;
  wire s_axil_arready;
  logic [11:0] s_axil_araddr = '0;
  wire s_axil_rvalid;
  logic s_axil_rready = 1'b0;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;

  // Descriptor reads
  wire m_axi_desc_arvalid;
  logic m_axi_desc_arready = 1'b0;
  wire [`PUD_DESC_ID_W-1:0] m_axi_desc_arid;
  wire [`PUD_ADDR_W-1:0] m_axi_desc_araddr;
  wire [7:0] m_axi_desc_arlen;
  wire [2:0] m_axi_desc_arsize;
  wire [1:0] m_axi_desc_arburst;
  logic m_axi_desc_rvalid = 1'b0;
  wire m_axi_desc_rready;
  logic [`PUD_DESC_ID_W-1:0] m_axi_desc_rid = '0;
  logic [`PUD_DESC_DATA_W-1:0] m_axi_desc_rdata = '0;
  logic [1:0] m_axi_desc_rresp = '0;
  logic m_axi_desc_rlast = 1'b0;

  // LLR stream
  logic s_axis_llr_tvalid = 1'b0;
  wire s_axis_llr_tready;
  logic [LLR_LANES*8-1:0] s_axis_llr_tdata = '0;
  logic [LLR_LANES-1:0] s_axis_llr_tkeep = '0;
  logic [`PUD_LLR_USER_W-1:0] s_axis_llr_tuser = '0;
  logic s_axis_llr_tlast = 1'b0;

  // HARQ memory
  wire m_axi_harq_awvalid;
  logic m_axi_harq_awready = 1'b0;
  wire [`PUD_HARQ_ID_W-1:0] m_axi_harq_awid;
  wire [`PUD_ADDR_W-1:0] m_axi_harq_awaddr;
  wire [7:0] m_axi_harq_awlen;
  wire [2:0] m_axi_harq_awsize;
  wire [1:0] m_axi_harq_awburst;
  wire m_axi_harq_wvalid;
  logic m_axi_harq_wready = 1'b0;
  wire [`PUD_LINE_W-1:0] m_axi_harq_wdata;
  wire [`PUD_LINE_W/8-1:0] m_axi_harq_wstrb;
  wire m_axi_harq_wlast;
  logic m_axi_harq_bvalid = 1'b0;
  wire m_axi_harq_bready;
  logic [`PUD_HARQ_ID_W-1:0] m_axi_harq_bid = '0;
  logic [1:0] m_axi_harq_bresp = '0;
  wire m_axi_harq_arvalid;
  logic m_axi_harq_arready = 1'b0;
  wire [`PUD_HARQ_ID_W-1:0] m_axi_harq_arid;
  wire [`PUD_ADDR_W-1:0] m_axi_harq_araddr;
  wire [7:0] m_axi_harq_arlen;
  wire [2:0] m_axi_harq_arsize;
  wire [1:0] m_axi_harq_arburst;
  logic m_axi_harq_rvalid = 1'b0;
  wire m_axi_harq_rready;
  logic [`PUD_HARQ_ID_W-1:0] m_axi_harq_rid = '0;
  logic [`PUD_LINE_W-1:0] m_axi_harq_rdata = '0;
  logic [1:0] m_axi_harq_rresp = '0;
  logic m_axi_harq_rlast = 1'b0;

  // Output streams
  wire m_axis_ack_tvalid;
  logic m_axis_ack_tready = 1'b0;
  wire [UCI_LANES*8-1:0] m_axis_ack_tdata;
  wire [UCI_LANES-1:0] m_axis_ack_tkeep;
  wire [`PUD_UCI_USER_W-1:0] m_axis_ack_tuser;
  wire m_axis_ack_tlast;
  wire m_axis_csi1_tvalid;
  logic m_axis_csi1_tready = 1'b0;
  wire [UCI_LANES*8-1:0] m_axis_csi1_tdata;
  wire [UCI_LANES-1:0] m_axis_csi1_tkeep;
  wire [`PUD_UCI_USER_W-1:0] m_axis_csi1_tuser;
  wire m_axis_csi1_tlast;
  wire m_axis_csi2_tvalid;
  logic m_axis_csi2_tready = 1'b0;
  wire [UCI_LANES*8-1:0] m_axis_csi2_tdata;
  wire [UCI_LANES-1:0] m_axis_csi2_tkeep;
  wire [`PUD_UCI_USER_W-1:0] m_axis_csi2_tuser;
  wire m_axis_csi2_tlast;
  wire m_axis_tb_tvalid;
  logic m_axis_tb_tready = 1'b0;
  wire [63:0] m_axis_tb_tdata;
  wire [7:0] m_axis_tb_tkeep;
  wire [`PUD_TB_USER_W-1:0] m_axis_tb_tuser;
  wire m_axis_tb_tlast;
  wire m_axis_soft_tvalid;
  logic m_axis_soft_tready = 1'b0;
  wire [255:0] m_axis_soft_tdata;
  wire [25:0] m_axis_soft_tuser;
  wire m_axis_soft_tlast;
  wire irq;

  pud_top u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awprot     (3'b000),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (4'hF),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arprot     (3'b000),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .m_axi_desc_arvalid(m_axi_desc_arvalid),
      .m_axi_desc_arready(m_axi_desc_arready),
      .m_axi_desc_arid   (m_axi_desc_arid),
      .m_axi_desc_araddr (m_axi_desc_araddr),
      .m_axi_desc_arlen  (m_axi_desc_arlen),
      .m_axi_desc_arsize (m_axi_desc_arsize),
      .m_axi_desc_arburst(m_axi_desc_arburst),
      .m_axi_desc_rvalid (m_axi_desc_rvalid),
      .m_axi_desc_rready (m_axi_desc_rready),
      .m_axi_desc_rid    (m_axi_desc_rid),
      .m_axi_desc_rdata  (m_axi_desc_rdata),
      .m_axi_desc_rresp  (m_axi_desc_rresp),
      .m_axi_desc_rlast  (m_axi_desc_rlast),
      .s_axis_llr_tvalid (s_axis_llr_tvalid),
      .s_axis_llr_tready (s_axis_llr_tready),
      .s_axis_llr_tdata  (s_axis_llr_tdata),
      .s_axis_llr_tkeep  (s_axis_llr_tkeep),
      .s_axis_llr_tuser  (s_axis_llr_tuser),
      .s_axis_llr_tlast  (s_axis_llr_tlast),
      .m_axi_harq_awvalid(m_axi_harq_awvalid),
      .m_axi_harq_awready(m_axi_harq_awready),
      .m_axi_harq_awid   (m_axi_harq_awid),
      .m_axi_harq_awaddr (m_axi_harq_awaddr),
      .m_axi_harq_awlen  (m_axi_harq_awlen),
      .m_axi_harq_awsize (m_axi_harq_awsize),
      .m_axi_harq_awburst(m_axi_harq_awburst),
      .m_axi_harq_wvalid (m_axi_harq_wvalid),
      .m_axi_harq_wready (m_axi_harq_wready),
      .m_axi_harq_wdata  (m_axi_harq_wdata),
      .m_axi_harq_wstrb  (m_axi_harq_wstrb),
      .m_axi_harq_wlast  (m_axi_harq_wlast),
      .m_axi_harq_bvalid (m_axi_harq_bvalid),
      .m_axi_harq_bready (m_axi_harq_bready),
      .m_axi_harq_bid    (m_axi_harq_bid),
      .m_axi_harq_bresp  (m_axi_harq_bresp),
      .m_axi_harq_arvalid(m_axi_harq_arvalid),
      .m_axi_harq_arready(m_axi_harq_arready),
      .m_axi_harq_arid   (m_axi_harq_arid),
      .m_axi_harq_araddr (m_axi_harq_araddr),
      .m_axi_harq_arlen  (m_axi_harq_arlen),
      .m_axi_harq_arsize (m_axi_harq_arsize),
      .m_axi_harq_arburst(m_axi_harq_arburst),
      .m_axi_harq_rvalid (m_axi_harq_rvalid),
      .m_axi_harq_rready (m_axi_harq_rready),
      .m_axi_harq_rid    (m_axi_harq_rid),
      .m_axi_harq_rdata  (m_axi_harq_rdata),
      .m_axi_harq_rresp  (m_axi_harq_rresp),
      .m_axi_harq_rlast  (m_axi_harq_rlast),
      .m_axis_ack_tvalid (m_axis_ack_tvalid),
      .m_axis_ack_tready (m_axis_ack_tready),
      .m_axis_ack_tdata  (m_axis_ack_tdata),
      .m_axis_ack_tkeep  (m_axis_ack_tkeep),
      .m_axis_ack_tuser  (m_axis_ack_tuser),
      .m_axis_ack_tlast  (m_axis_ack_tlast),
      .m_axis_csi1_tvalid(m_axis_csi1_tvalid),
      .m_axis_csi1_tready(m_axis_csi1_tready),
      .m_axis_csi1_tdata (m_axis_csi1_tdata),
      .m_axis_csi1_tkeep (m_axis_csi1_tkeep),
      .m_axis_csi1_tuser (m_axis_csi1_tuser),
      .m_axis_csi1_tlast (m_axis_csi1_tlast),
      .m_axis_csi2_tvalid(m_axis_csi2_tvalid),
      .m_axis_csi2_tready(m_axis_csi2_tready),
      .m_axis_csi2_tdata (m_axis_csi2_tdata),
      .m_axis_csi2_tkeep (m_axis_csi2_tkeep),
      .m_axis_csi2_tuser (m_axis_csi2_tuser),
      .m_axis_csi2_tlast (m_axis_csi2_tlast),
      .m_axis_tb_tvalid  (m_axis_tb_tvalid),
      .m_axis_tb_tready  (m_axis_tb_tready),
      .m_axis_tb_tdata   (m_axis_tb_tdata),
      .m_axis_tb_tkeep   (m_axis_tb_tkeep),
      .m_axis_tb_tuser   (m_axis_tb_tuser),
      .m_axis_tb_tlast   (m_axis_tb_tlast),
      .m_axis_soft_tvalid(m_axis_soft_tvalid),
      .m_axis_soft_tready(m_axis_soft_tready),
      .m_axis_soft_tdata (m_axis_soft_tdata),
      .m_axis_soft_tuser (m_axis_soft_tuser),
      .m_axis_soft_tlast (m_axis_soft_tlast),
      .irq               (irq)
  );

  // Random known inputs: responses without requests, stray stream beats and
  // random readies, which the block must drop or count with its outputs known
  always @(negedge clk) begin
    if (random_inputs) begin
      m_axi_desc_arready <= $urandom_range(1);
      m_axi_desc_rvalid <= $urandom_range(7) == 0;
      m_axi_desc_rid <= $urandom;
      m_axi_desc_rdata <= {$urandom, $urandom};
      m_axi_desc_rresp <= $urandom;
      m_axi_desc_rlast <= $urandom_range(1);
      s_axis_llr_tvalid <= $urandom_range(3) == 0;
      s_axis_llr_tdata <= {(LLR_LANES / 4) {$urandom}};
      s_axis_llr_tkeep <= {(LLR_LANES / 8) {8'($urandom)}};
      s_axis_llr_tuser <= $urandom;
      s_axis_llr_tlast <= $urandom_range(1);
      m_axi_harq_awready <= $urandom_range(1);
      m_axi_harq_wready <= $urandom_range(1);
      m_axi_harq_bvalid <= $urandom_range(7) == 0;
      m_axi_harq_bid <= $urandom;
      m_axi_harq_bresp <= $urandom;
      m_axi_harq_arready <= $urandom_range(1);
      m_axi_harq_rvalid <= $urandom_range(7) == 0;
      m_axi_harq_rid <= $urandom;
      m_axi_harq_rdata <= {(`PUD_LINE_W / 32) {$urandom}};
      m_axi_harq_rresp <= $urandom;
      m_axi_harq_rlast <= $urandom_range(1);
      m_axis_ack_tready <= $urandom_range(1);
      m_axis_csi1_tready <= $urandom_range(1);
      m_axis_csi2_tready <= $urandom_range(1);
      m_axis_tb_tready <= $urandom_range(1);
      m_axis_soft_tready <= $urandom_range(1);
    end
  end

  task automatic quiet_inputs();
    random_inputs = 1'b0;
    m_axi_desc_arready = 1'b1;
    m_axi_desc_rvalid = 1'b0;
    s_axis_llr_tvalid = 1'b0;
    m_axi_harq_awready = 1'b1;
    m_axi_harq_wready = 1'b1;
    m_axi_harq_bvalid = 1'b0;
    m_axi_harq_arready = 1'b1;
    m_axi_harq_rvalid = 1'b0;
    m_axis_ack_tready = 1'b1;
    m_axis_csi1_tready = 1'b1;
    m_axis_csi2_tready = 1'b1;
    m_axis_tb_tready = 1'b1;
    m_axis_soft_tready = 1'b1;
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_arvalid = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // One register read, which must answer within 100 cycles with the ID value
  task automatic read_id();
    int wait_cycles = 0;
    s_axil_araddr = REG_ID;
    s_axil_arvalid = 1'b1;
    s_axil_rready = 1'b1;
    @(posedge clk);
    while (!s_axil_arready && wait_cycles < 100) begin
      wait_cycles++;
      @(posedge clk);
    end
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    while (s_axil_rvalid !== 1'b1 && wait_cycles < 100) begin
      wait_cycles++;
      @(negedge clk);
    end
    if (s_axil_rvalid !== 1'b1 || s_axil_rdata !== ID_VALUE || s_axil_rresp !== 2'b00) begin
      errors++;
      $error("ID read: rvalid %b data %h resp %b, expected %h", s_axil_rvalid, s_axil_rdata,
             s_axil_rresp, ID_VALUE);
    end
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // From unknown state, idle inputs
    quiet_inputs();
    apply_reset();
    repeat (IDLE_CYCLES) @(negedge clk);
    read_id();

    // Random known inputs, then a reset in the middle of them
    random_inputs = 1'b1;
    repeat (RANDOM_CYCLES) @(negedge clk);
    apply_reset();
    repeat (RANDOM_CYCLES) @(negedge clk);
    quiet_inputs();
    repeat (IDLE_CYCLES) @(negedge clk);
    read_id();

    if (errors == 0) $display("PASS");
    else $error("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
