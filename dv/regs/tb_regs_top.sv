// Register path through the whole top, from the ring to the completion records
`include "pud_defs.vh"

module tb_regs_top;

  localparam LLR_LANES = `PUD_LLR_LANES;
  localparam [39:0] RING_BASE = 40'h00_8000_0000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;
  integer errors = 0;

  reg awvalid = 1'b0, wvalid = 1'b0, bready = 1'b0, arvalid = 1'b0, rready = 1'b0;
  reg [11:0] awaddr, araddr;
  reg [31:0] wdata;
  wire awready, wready, bvalid, arready, rvalid;
  wire [1:0] bresp, rresp;
  wire [31:0] rdata;

  wire desc_arvalid;
  reg desc_arready = 1'b1;
  wire [3:0] desc_arid;
  wire [39:0] desc_araddr;
  wire [7:0] desc_arlen;
  wire [2:0] desc_arsize;
  wire [1:0] desc_arburst;
  reg desc_rvalid = 1'b0;
  wire desc_rready;
  reg [63:0] desc_rdata;
  reg desc_rlast;

  reg llr_tvalid = 1'b0;
  wire llr_tready;
  reg [LLR_LANES*8-1:0] llr_tdata;
  reg [LLR_LANES-1:0] llr_tkeep;
  reg [1:0] llr_tuser;
  reg llr_tlast;

  wire [2:0] uci_tvalid;
  wire [3*256-1:0] uci_tdata;
  wire [3*32-1:0] uci_tkeep;
  wire [3*18-1:0] uci_tuser;
  wire [2:0] uci_tlast;
  wire tb_tvalid;
  wire [63:0] tb_tdata;
  wire [7:0] tb_tkeep;
  wire [17:0] tb_tuser;
  wire tb_tlast;
  wire tb_tid;
  wire irq;

  wire harq_awvalid, harq_wvalid, harq_arvalid, harq_bready, harq_rready;
  wire [4:0] harq_awid, harq_arid;
  wire [39:0] harq_awaddr, harq_araddr;
  wire [7:0] harq_awlen, harq_arlen;
  wire [2:0] harq_awsize, harq_arsize;
  wire [1:0] harq_awburst, harq_arburst;
  wire [255:0] harq_wdata;
  wire [31:0] harq_wstrb;
  wire harq_wlast;

  reg harq_bvalid = 1'b0;
  reg [4:0] harq_bid;
  reg harq_rvalid = 1'b0;
  reg [4:0] harq_rid;
  reg harq_rlast;
  reg [1:0] harq_rresp = 2'b00;

  pud_top dut (
      .clk(clk), .rst_n(rst_n),
      .s_axil_awvalid(awvalid), .s_axil_awready(awready), .s_axil_awaddr(awaddr),
      .s_axil_awprot(3'd0), .s_axil_wvalid(wvalid), .s_axil_wready(wready), .s_axil_wdata(wdata),
      .s_axil_wstrb(4'hf), .s_axil_bvalid(bvalid), .s_axil_bready(bready), .s_axil_bresp(bresp),
      .s_axil_arvalid(arvalid), .s_axil_arready(arready), .s_axil_araddr(araddr),
      .s_axil_arprot(3'd0), .s_axil_rvalid(rvalid), .s_axil_rready(rready), .s_axil_rdata(rdata),
      .s_axil_rresp(rresp),
      .m_axi_desc_arvalid(desc_arvalid), .m_axi_desc_arready(desc_arready),
      .m_axi_desc_arid(desc_arid), .m_axi_desc_araddr(desc_araddr), .m_axi_desc_arlen(desc_arlen),
      .m_axi_desc_arsize(desc_arsize), .m_axi_desc_arburst(desc_arburst),
      .m_axi_desc_rvalid(desc_rvalid), .m_axi_desc_rready(desc_rready), .m_axi_desc_rid(4'd0),
      .m_axi_desc_rdata(desc_rdata), .m_axi_desc_rresp(2'b00), .m_axi_desc_rlast(desc_rlast),
      .s_axis_llr_tvalid(llr_tvalid), .s_axis_llr_tready(llr_tready), .s_axis_llr_tdata(llr_tdata),
      .s_axis_llr_tkeep(llr_tkeep), .s_axis_llr_tuser(llr_tuser), .s_axis_llr_tlast(llr_tlast),
      .m_axi_harq_awvalid(harq_awvalid), .m_axi_harq_awready(1'b1), .m_axi_harq_awid(harq_awid),
      .m_axi_harq_awaddr(harq_awaddr), .m_axi_harq_awlen(harq_awlen),
      .m_axi_harq_awsize(harq_awsize), .m_axi_harq_awburst(harq_awburst),
      .m_axi_harq_wvalid(harq_wvalid), .m_axi_harq_wready(1'b1), .m_axi_harq_wdata(harq_wdata),
      .m_axi_harq_wstrb(harq_wstrb), .m_axi_harq_wlast(harq_wlast),
      .m_axi_harq_bvalid(harq_bvalid), .m_axi_harq_bready(harq_bready), .m_axi_harq_bid(harq_bid),
      .m_axi_harq_bresp(2'b00), .m_axi_harq_arvalid(harq_arvalid), .m_axi_harq_arready(1'b1),
      .m_axi_harq_arid(harq_arid), .m_axi_harq_araddr(harq_araddr), .m_axi_harq_arlen(harq_arlen),
      .m_axi_harq_arsize(harq_arsize), .m_axi_harq_arburst(harq_arburst),
      .m_axi_harq_rvalid(harq_rvalid), .m_axi_harq_rready(harq_rready), .m_axi_harq_rid(harq_rid),
      .m_axi_harq_rdata(256'd0), .m_axi_harq_rresp(harq_rresp), .m_axi_harq_rlast(harq_rlast),
      .m_axis_ack_tvalid(uci_tvalid[0]), .m_axis_ack_tready(1'b1),
      .m_axis_ack_tdata(uci_tdata[0+:256]), .m_axis_ack_tkeep(uci_tkeep[0+:32]),
      .m_axis_ack_tuser(uci_tuser[0+:18]), .m_axis_ack_tlast(uci_tlast[0]),
      .m_axis_csi1_tvalid(uci_tvalid[1]), .m_axis_csi1_tready(1'b1),
      .m_axis_csi1_tdata(uci_tdata[256+:256]), .m_axis_csi1_tkeep(uci_tkeep[32+:32]),
      .m_axis_csi1_tuser(uci_tuser[18+:18]), .m_axis_csi1_tlast(uci_tlast[1]),
      .m_axis_csi2_tvalid(uci_tvalid[2]), .m_axis_csi2_tready(1'b1),
      .m_axis_csi2_tdata(uci_tdata[512+:256]), .m_axis_csi2_tkeep(uci_tkeep[64+:32]),
      .m_axis_csi2_tuser(uci_tuser[36+:18]), .m_axis_csi2_tlast(uci_tlast[2]),
      .m_axis_tb_tvalid(tb_tvalid), .m_axis_tb_tready(1'b1), .m_axis_tb_tdata(tb_tdata),
      .m_axis_tb_tkeep(tb_tkeep), .m_axis_tb_tuser(tb_tuser), .m_axis_tb_tlast(tb_tlast),
      .m_axis_tb_tid(tb_tid),
      .m_axis_soft_tvalid(), .m_axis_soft_tready(1'b1), .m_axis_soft_tdata(), .m_axis_soft_tuser(),
      .m_axis_soft_tlast(), .irq(irq)
  );

  // HARQ writes are taken at once and answered in order, b_delay cycles after
  // their last W beat
  reg [4:0] b_ids[$];
  longint b_due[$];
  longint cycle = 0;
  integer b_delay = 0;
  longint last_b_cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      b_ids.delete();
      b_due.delete();
      harq_bvalid <= 1'b0;
    end else begin
      if (harq_awvalid) b_ids.push_back(harq_awid);
      if (harq_wvalid && harq_wlast) b_due.push_back(cycle + b_delay);
      if (harq_bvalid && harq_bready) begin
        harq_bvalid  <= 1'b0;
        last_b_cycle <= cycle;
      end
      if ((!harq_bvalid || harq_bready) && b_due.size() > 0 && b_due[0] <= cycle &&
          b_ids.size() > 0) begin
        harq_bvalid <= 1'b1;
        harq_bid <= b_ids.pop_front();
        void'(b_due.pop_front());
      end
    end
  end

  // HARQ reads return zeros, one burst after another; the first beat after
  // r_fail is set returns SLVERR
  reg [12:0] r_bursts[$];
  integer r_beat = 0;
  reg r_fail = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      r_bursts.delete();
      harq_rvalid <= 1'b0;
      r_beat = 0;
    end else begin
      if (harq_arvalid) r_bursts.push_back({harq_arlen, harq_arid});
      if (harq_rvalid && harq_rready) begin
        r_beat = r_beat + 1;
        if (harq_rlast) begin
          void'(r_bursts.pop_front());
          r_beat = 0;
        end
      end
      if (!harq_rvalid || harq_rready) begin
        harq_rvalid <= r_bursts.size() > 0;
        harq_rresp  <= 2'b00;
        if (r_bursts.size() > 0) begin
          harq_rid <= r_bursts[0][4:0];
          harq_rlast <= r_beat == r_bursts[0][12:5];
          if (r_fail) begin
            harq_rresp <= 2'b10;
            r_fail = 1'b0;
          end
        end
      end
    end
  end

  // A bad MAGIC, then a HARQ-ACK-only job of 5 bits on 4 REs
  reg [31:0] desc[0:1023];
  integer i;
  initial begin
    for (i = 0; i < 1024; i = i + 1) desc[i] = 32'd0;
    desc[0] = 32'h5A00_0011;
    desc[1] = 32'h2000_0000;
    desc[2] = 32'h0001_0101;
    desc[128 + 0] = 32'hA502_0022;
    desc[128 + 1] = 32'h2000_0000;
    desc[128 + 2] = 32'h0001_0101;
    desc[128 + 8] = 32'd5;
    desc[128 + 9] = 32'd8;
    desc[128 + 16] = 32'd4;
    desc[128 + 18] = 32'h0001_0004;
    // UL-SCH of A = 100 on BG2 (Zc = 20), QPSK on 300 REs, all-zero transport block
    desc[256 + 0] = 32'hA51A_0033;
    desc[256 + 1] = 32'h2100_0064;
    desc[256 + 2] = 32'h0008_0101;
    desc[256 + 3] = 32'h1000_0000;
    desc[256 + 14] = 32'd600;
    desc[256 + 16] = 32'd300;
    // Two code blocks on BG1 (A = 8448, Zc = 208), a new transmission and then rv 2 combining
    desc[384 + 0] = 32'hA51A_0044;
    desc[384 + 1] = 32'h2000_2100;
    desc[384 + 2] = 32'h1008_0101;
    desc[384 + 3] = 32'h2000_0000;
    desc[384 + 5] = 32'h0010_0000;
    desc[384 + 14] = 32'd8000;
    desc[384 + 16] = 32'd4000;
    desc[512 + 0] = 32'hA51E_0055;
    desc[512 + 1] = 32'h2000_2100;
    desc[512 + 2] = 32'h1008_0121;
    desc[512 + 3] = 32'h2000_0000;
    desc[512 + 5] = 32'h0010_0000;
    desc[512 + 14] = 32'd8000;
    desc[512 + 16] = 32'd4000;
  end

  // Descriptor memory, one burst at a time
  reg busy = 1'b0;
  reg [39:0] burst_addr;
  integer beat;
  always @(posedge clk) begin
    if (desc_arvalid && desc_arready && !busy) begin
      busy <= 1'b1;
      burst_addr <= desc_araddr;
      beat = 0;
      desc_arready <= 1'b0;
    end
    if (desc_rvalid && desc_rready) begin
      beat = beat + 1;
      if (desc_rlast) begin
        busy <= 1'b0;
        desc_arready <= 1'b1;
      end
    end
    if (busy && !(desc_rvalid && desc_rready && desc_rlast)) begin
      desc_rvalid <= 1'b1;
      desc_rdata <= {desc[(burst_addr - RING_BASE) / 4 + 2 * beat + 1],
                     desc[(burst_addr - RING_BASE) / 4 + 2 * beat]};
      desc_rlast <= beat == 63;
    end else begin
      desc_rvalid <= 1'b0;
    end
  end

  // UCI packets seen
  integer ack_beats = 0;
  integer tb_beats = 0;
  reg [63:0] tb_status;
  reg tb_nonzero = 1'b0;
  reg [15:0] tb_tag = 16'h0033;
  reg ulsch_job = 1'b0;
  longint tb_last_cycle = 0;
  longint record_cycle = 0;
  always @(posedge clk) begin
    if (rst_n && dut.u_regs.comp_written) record_cycle <= cycle;
  end
  reg [255:0] ack_data;
  reg [17:0] ack_user;
  always @(posedge clk) begin
    if (rst_n && uci_tvalid[0]) begin
      ack_beats = ack_beats + 1;
      ack_data = uci_tdata[0+:256];
      ack_user = uci_tuser[0+:18];
    end
    if (rst_n && tb_tvalid) begin
      tb_beats = tb_beats + 1;
      if (tb_tlast) begin
        tb_status = tb_tdata;
        tb_last_cycle = cycle;
      end
      else if (tb_tdata !== 64'd0) tb_nonzero = 1'b1;
      if (tb_tuser[15:0] !== tb_tag) tb_nonzero = 1'b1;
      if (tb_tid !== 1'b0) begin
        $error("TB beat on TID %b in a run without URGENT", tb_tid);
        errors = errors + 1;
      end
    end
    if (rst_n && (uci_tvalid[1] || uci_tvalid[2] || (tb_tvalid && !ulsch_job))) begin
      $error("output on a stream the jobs do not use");
      errors = errors + 1;
    end
  end

  task automatic axil_write(input [11:0] addr, input [31:0] data);
    reg aw_take, w_take;
    @(negedge clk);
    awvalid = 1'b1;
    awaddr = addr;
    wvalid = 1'b1;
    wdata = data;
    while (awvalid || wvalid) begin
      aw_take = awvalid && awready;
      w_take = wvalid && wready;
      @(negedge clk);
      if (aw_take) awvalid = 1'b0;
      if (w_take) wvalid = 1'b0;
    end
    bready = 1'b1;
    while (!bvalid) @(negedge clk);
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic axil_read(input [11:0] addr, output [31:0] data);
    reg take;
    @(negedge clk);
    arvalid = 1'b1;
    araddr = addr;
    take = 1'b0;
    while (!take) begin
      take = arready;
      @(negedge clk);
    end
    arvalid = 1'b0;
    rready = 1'b1;
    while (!rvalid) @(negedge clk);
    data = rdata;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic expect_reg(input [11:0] addr, input [31:0] value, input string what);
    reg [31:0] data;
    axil_read(addr, data);
    if (data !== value) begin
      $error("%s: %h reads %h, expected %h", what, addr, data, value);
      errors = errors + 1;
    end
  endtask

  task automatic send_beat(input [LLR_LANES*8-1:0] data, input [LLR_LANES-1:0] keep,
                           input [1:0] user, input last);
    @(negedge clk);
    llr_tvalid = 1'b1;
    llr_tdata = data;
    llr_tkeep = keep;
    llr_tuser = user;
    llr_tlast = last;
    @(posedge clk);
    while (!llr_tready) @(posedge clk);
    @(negedge clk);
    llr_tvalid = 1'b0;
  endtask

  initial begin
    reg [31:0] data;
    integer timeout;
    integer k;
    integer j;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    expect_reg(12'h000, 32'h5055_4401, "ID");
    expect_reg(12'h004, {7'd0, 9'(`PUD_Z_LANES), 3'd0, 5'(LLR_LANES), 4'd0, 4'(`PUD_ENGINES)},
               "BUILD");

    // Park ring registers reach the units, and nothing parks without URGENT
    expect_reg(12'h094, 32'd0, "PARK_BASE_LO after reset");
    expect_reg(12'h098, 32'd0, "PARK_BASE_HI after reset");
    expect_reg(12'h09C, 32'd0, "PARK_BLOCKS after reset");
    axil_write(12'h094, 32'h4567_8BCD);
    axil_write(12'h098, 32'h0000_0123);
    axil_write(12'h09C, 32'h0000_0104);
    expect_reg(12'h094, 32'h4567_8A00, "PARK_BASE_LO");
    expect_reg(12'h098, 32'h0000_0023, "PARK_BASE_HI");
    expect_reg(12'h09C, 32'h0000_0004, "PARK_BLOCKS");
    if (dut.park_base !== 40'h23_4567_8A00 || dut.park_blocks !== 8'h04) begin
      $error("park_base %h, park_blocks %h", dut.park_base, dut.park_blocks);
      errors = errors + 1;
    end
    axil_write(12'h018, RING_BASE[31:0]);
    axil_write(12'h01C, {24'd0, RING_BASE[39:32]});
    axil_write(12'h020, 32'd8);
    axil_write(12'h014, 32'hF);
    axil_write(12'h008, 32'h1);
    axil_write(12'h024, 32'd2);

    // The rejected job's beats are drained, the next job's beats are used
    send_beat({LLR_LANES{8'h11}}, {LLR_LANES{1'b1}}, 2'b11, 1'b1);
    send_beat({{(LLR_LANES - 8) {8'h00}}, 8'd8, 8'd7, 8'd6, 8'd5, 8'd4, 8'd3, 8'd2, 8'd1},
              {{(LLR_LANES - 8) {1'b0}}, 8'hFF}, 2'b11, 1'b1);

    timeout = 0;
    data = 0;
    while (data[4:0] < 2 && timeout < 200) begin
      axil_read(12'h02C, data);
      timeout = timeout + 1;
    end
    expect_reg(12'h02C, 32'd2, "two records");
    expect_reg(12'h040, {5'd0, 3'd0, 8'h01, 16'h0011}, "rejected job record");
    axil_write(12'h030, 32'h1);
    expect_reg(12'h040, {5'd0, 3'd0, 8'h00, 16'h0022}, "HARQ-ACK job record");
    axil_write(12'h030, 32'h1);
    expect_reg(12'h078, 32'd1, "STAT_DESC_ERR");
    expect_reg(12'h060, 32'd2, "STAT_JOBS");
    expect_reg(12'h028, 32'd2, "RING_HEAD");
    expect_reg(12'h00C, 32'h1, "STATUS idle");
    expect_reg(12'h010, 32'h3, "COMPLETION and ERROR");
    if (!irq) begin
      $error("irq low");
      errors = errors + 1;
    end
    if (ack_beats != 1 || ack_user[15:0] !== 16'h0022) begin
      $error("HARQ-ACK packet: %0d beats, tuser %h", ack_beats, ack_user);
      errors = errors + 1;
    end
    // Reed-Muller folding of 8 values onto 32 positions, the rest 0
    for (k = 0; k < 32; k = k + 1) begin
      if (ack_data[8*k+:8] !== ((k < 8) ? 8'(k + 1) : 8'd0)) begin
        $error("HARQ-ACK value %0d is %0d", k, $signed(ack_data[8*k+:8]));
        errors = errors + 1;
      end
    end

    // A UL-SCH job through the whole chain: 600 LLRs of strong zeros
    if ($test$plusargs("ulsch")) begin
      ulsch_job = 1'b1;
      axil_write(12'h024, 32'd3);
      for (k = 0; k < 600; k = k + LLR_LANES) begin
        send_beat({LLR_LANES{8'd100}}, (600 - k >= LLR_LANES) ? {LLR_LANES{1'b1}} :
                  {LLR_LANES{1'b1}} >> (LLR_LANES - (600 - k)), {1'b0, k == 0} | {k == 0, 1'b0},
                  k + LLR_LANES >= 600);
      end
      timeout = 0;
      data = 0;
      while (data[4:0] < 1 && timeout < 2000) begin
        axil_read(12'h02C, data);
        timeout = timeout + 1;
      end
      expect_reg(12'h040, {5'd0, 1'b1, 1'b1, 8'h00, 16'h0033}, "UL-SCH job record");
      axil_read(12'h044, data);
      if (data[7:0] !== 8'd1 || data[15:8] !== 8'd0) begin
        $error("UL-SCH record word 1 %h", data);
        errors = errors + 1;
      end
      axil_write(12'h030, 32'h1);
      if (tb_beats != 3 || tb_nonzero || tb_status[0] !== 1'b1) begin
        $error("TB packet: %0d beats, nonzero %b, status %h", tb_beats, tb_nonzero, tb_status);
        errors = errors + 1;
      end
      expect_reg(12'h064, 32'd1, "STAT_BLOCKS");

      // Two blocks, new and then combining at rv 2, 8000 LLRs each. The combining
      // job gets one SLVERR read beat and write responses 3000 cycles late, so
      // its TB leaves before its HARQ report and the record must wait for it.
      for (j = 0; j < 2; j = j + 1) begin
        tb_beats = 0;
        tb_tag = (j == 0) ? 16'h0044 : 16'h0055;
        if (j == 1) begin
          b_delay = 3000;
          r_fail  = 1'b1;
        end
        axil_write(12'h024, 32'(4 + j));
        for (k = 0; k < 8000; k = k + LLR_LANES) begin
          send_beat({LLR_LANES{8'd100}}, {LLR_LANES{1'b1}}, {1'b0, k == 0} | {k == 0, 1'b0},
                    k + LLR_LANES >= 8000);
        end
        timeout = 0;
        data = 0;
        while (data[4:0] < 1 && timeout < 4000) begin
          axil_read(12'h02C, data);
          timeout = timeout + 1;
        end
        expect_reg(12'h040, {5'd0, 1'b1, 1'b1, (j == 1) ? 8'h04 : 8'h00, tb_tag},
                   "two-block record");
        if (j == 1 && !(tb_last_cycle < last_b_cycle && last_b_cycle < record_cycle)) begin
          $error("TB at %0d, last B at %0d, record at %0d: the record must follow the late B",
                 tb_last_cycle, last_b_cycle, record_cycle);
          errors = errors + 1;
        end
        axil_read(12'h044, data);
        if (data[7:0] !== 8'd2 || data[15:8] !== 8'd0) begin
          $error("two-block record word 1 %h", data);
          errors = errors + 1;
        end
        axil_write(12'h030, 32'h1);
        if (tb_beats != 133 || tb_nonzero || tb_status[0] !== 1'b1) begin
          $error("TB packet %h: %0d beats, bad data or tag %b, status %h", tb_tag, tb_beats,
                 tb_nonzero, tb_status);
          errors = errors + 1;
        end
      end
      expect_reg(12'h064, 32'd5, "STAT_BLOCKS after the two-block jobs");
      expect_reg(12'h07C, 32'd1, "STAT_AXI_ERR counts the one failed beat");
      b_delay = 0;
    end

    expect_reg(12'h0A0, 32'd0, "STAT_PREEMPT");
    expect_reg(12'h0A4, 32'd0, "STAT_PARKED");
    expect_reg(12'h0A8, 32'd0, "STAT_RESUMED");

    // Quiesce with nothing in flight completes at once
    axil_write(12'h008, 32'h2);
    expect_reg(12'h00C, 32'h3, "STATUS quiesced");
    expect_reg(12'h010, 32'hB, "QUIESCED interrupt");

    if (errors == 0) $display("PASS tb_regs_top");
    else $error("FAIL tb_regs_top: %0d errors", errors);
    $finish;
  end

  initial begin
    #400000;
    $error("tb_regs_top timed out");
    $finish;
  end

endmodule
