// Register file netlist against the register map, from unknown values
`include "pud_defs.vh"

module tb_regs_gates;

  localparam [31:0] ID_VALUE = 32'h5055_4401;
  localparam [31:0] BUILD_VALUE = (32'd384 << 16) | (32'd16 << 8) | 32'd2;
  localparam [31:0] RING_BASE_LO_MASK = 32'hFFFF_FE00;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  integer errors = 0;

  reg awvalid = 1'b0;
  wire awready;
  reg [11:0] awaddr = 12'd0;
  reg wvalid = 1'b0;
  wire wready;
  reg [31:0] wdata = 32'd0;
  wire bvalid;
  reg bready = 1'b0;
  wire [1:0] bresp;
  reg arvalid = 1'b0;
  wire arready;
  reg [11:0] araddr = 12'd0;
  wire rvalid;
  reg rready = 1'b0;
  wire [31:0] rdata;
  wire [1:0] rresp;

  wire enable;
  wire quiesce;
  wire [`PUD_ADDR_W-1:0] ring_base;
  wire [15:0] ring_head;
  wire [15:0] ring_tail;
  wire slot_free_valid;
  wire [`PUD_SLOT_W-1:0] slot_free_slot;
  wire irq;

  pud_regs dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axil_awvalid  (awvalid),
      .s_axil_awready  (awready),
      .s_axil_awaddr   (awaddr),
      .s_axil_awprot   (3'd0),
      .s_axil_wvalid   (wvalid),
      .s_axil_wready   (wready),
      .s_axil_wdata    (wdata),
      .s_axil_wstrb    (4'hF),
      .s_axil_bvalid   (bvalid),
      .s_axil_bready   (bready),
      .s_axil_bresp    (bresp),
      .s_axil_arvalid  (arvalid),
      .s_axil_arready  (arready),
      .s_axil_araddr   (araddr),
      .s_axil_arprot   (3'd0),
      .s_axil_rvalid   (rvalid),
      .s_axil_rready   (rready),
      .s_axil_rdata    (rdata),
      .s_axil_rresp    (rresp),
      .enable          (enable),
      .quiesce         (quiesce),
      .ring_base       (ring_base),
      .ring_head       (ring_head),
      .ring_tail       (ring_tail),
      .fetch_issued    (1'b0),
      .slot_free_valid (slot_free_valid),
      .slot_free_slot  (slot_free_slot),
      .job_valid       (1'b0),
      .job_slot        ({`PUD_SLOT_W{1'b0}}),
      .job_tag         ({`PUD_TAG_W{1'b0}}),
      .job_part1       (1'b0),
      .job_flags       ({`PUD_ERR_W{1'b0}}),
      .job_expect      (5'd0),
      .desc_stray      (1'b0),
      .desc_axi_err    (1'b0),
      .ingest_err_valid(1'b0),
      .ingest_err_slot ({`PUD_SLOT_W{1'b0}}),
      .ingest_err_flags({`PUD_ERR_W{1'b0}}),
      .frame_drop      (1'b0),
      .harq_done_valid (1'b0),
      .harq_done_slot  ({`PUD_SLOT_W{1'b0}}),
      .harq_done_flags ({`PUD_ERR_W{1'b0}}),
      .harq_stray      (2'd0),
      .harq_axi_err    (2'd0),
      .uci_done_valid  (3'd0),
      .uci_done_slot   ({3 * `PUD_SLOT_W{1'b0}}),
      .tb_valid        (1'b0),
      .tb_slot         ({`PUD_SLOT_W{1'b0}}),
      .tb_status       ({`PUD_TBST_W{1'b0}}),
      .blk_valid       (1'b0),
      .blk_iters       ({`PUD_ITER_W{1'b0}}),
      .blk_early       (1'b0),
      .unit_idle       (1'b1),
      .irq             (irq)
  );

  // Register access
  task automatic axil_write(input [11:0] address, input [31:0] value);
    integer waited;
    begin
      @(negedge clk);
      awaddr  = address;
      awvalid = 1'b1;
      wdata   = value;
      wvalid  = 1'b1;
      bready  = 1'b1;
      waited  = 0;
      while ((awvalid || wvalid) && waited < 100) begin
        @(posedge clk);
        if (awready) awvalid <= 1'b0;
        if (wready) wvalid <= 1'b0;
        @(negedge clk);
        waited = waited + 1;
      end
      while (!bvalid && waited < 100) begin
        @(negedge clk);
        waited = waited + 1;
      end
      if (waited >= 100 || bresp !== 2'b00) begin
        $error("write of %h to %h: no OKAY response", value, address);
        errors = errors + 1;
      end
      @(negedge clk);
      bready = 1'b0;
    end
  endtask

  task automatic expect_reg(input [11:0] address, input [31:0] value, input [8*24-1:0] name);
    integer waited;
    begin
      @(negedge clk);
      araddr  = address;
      arvalid = 1'b1;
      rready  = 1'b1;
      waited  = 0;
      while (arvalid && waited < 100) begin
        @(posedge clk);
        if (arready) arvalid <= 1'b0;
        @(negedge clk);
        waited = waited + 1;
      end
      while (!rvalid && waited < 100) begin
        @(negedge clk);
        waited = waited + 1;
      end
      if (waited >= 100 || rdata !== value || rresp !== 2'b00) begin
        $error("%0s: read %h, expected %h", name, rdata, value);
        errors = errors + 1;
      end
      @(negedge clk);
      rready = 1'b0;
    end
  endtask

  initial begin
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Reset values
    expect_reg(12'h000, ID_VALUE, "ID");
    expect_reg(12'h004, BUILD_VALUE, "BUILD");
    expect_reg(12'h008, 32'd0, "CTRL");
    expect_reg(12'h010, 32'd0, "IRQ_STATUS");
    expect_reg(12'h014, 32'd0, "IRQ_ENABLE");
    expect_reg(12'h018, 32'd0, "RING_BASE_LO");
    expect_reg(12'h020, 32'd0, "RING_SIZE");
    expect_reg(12'h028, 32'd0, "RING_HEAD");
    expect_reg(12'h02C, 32'd0, "COMP_LEVEL");
    expect_reg(12'h040, 32'd0, "COMP_DATA0");
    expect_reg(12'h060, 32'd0, "STAT_JOBS");
    expect_reg(12'h080, 32'd0, "STAT_STRAY");
    expect_reg(12'h100, 32'd0, "unmapped");

    // Ring set-up while disabled, then enable
    axil_write(12'h018, 32'hFFFF_FFFF);
    axil_write(12'h01C, 32'h0000_00A5);
    axil_write(12'h020, 32'd5);
    axil_write(12'h024, 32'd3);
    axil_write(12'h024, 32'd5);
    expect_reg(12'h018, RING_BASE_LO_MASK, "RING_BASE_LO masked");
    expect_reg(12'h01C, 32'h0000_00A5, "RING_BASE_HI");
    expect_reg(12'h020, 32'd5, "RING_SIZE");
    expect_reg(12'h024, 32'd3, "RING_TAIL keeps 3");
    if (ring_base !== {8'hA5, RING_BASE_LO_MASK} || ring_tail !== 16'd3 || ring_head !== 16'd0) begin
      $error("ring ports: base %h tail %h head %h", ring_base, ring_tail, ring_head);
      errors = errors + 1;
    end
    axil_write(12'h008, 32'd1);
    expect_reg(12'h008, 32'd1, "CTRL");
    axil_write(12'h020, 32'd9);
    expect_reg(12'h020, 32'd5, "RING_SIZE held while enabled");
    if (!enable || quiesce) begin
      $error("enable %b quiesce %b after CTRL = 1", enable, quiesce);
      errors = errors + 1;
    end

    if (errors == 0) $display("PASS tb_regs_gates");
    else $fatal(1, "FAIL tb_regs_gates: %0d errors", errors);
    $finish;
  end

endmodule
