// Register file against the register map and completion rules of the interface
`include "pud_defs.vh"

module tb_regs;

  // A netlist is the unit synthesized alone, with its default of one idle
  // input and no parameters left to set
`ifdef PUD_NETLIST
  localparam IDLE_W = 1;
`else
  localparam IDLE_W = 3;
`endif

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  integer errors = 0;

  reg         awvalid = 1'b0;
  wire        awready;
  reg  [11:0] awaddr;
  reg         wvalid = 1'b0;
  wire        wready;
  reg  [31:0] wdata;
  wire        bvalid;
  reg         bready = 1'b0;
  wire [ 1:0] bresp;
  reg         arvalid = 1'b0;
  wire        arready;
  reg  [11:0] araddr;
  wire        rvalid;
  reg         rready = 1'b0;
  wire [31:0] rdata;
  wire [ 1:0] rresp;

  wire        enable;
  wire        quiesce;
  wire [39:0] ring_base;
  wire [15:0] ring_head;
  wire [15:0] ring_tail;
  reg         fetch_issued = 1'b0;
  wire        slot_free_valid;
  wire [ 3:0] slot_free_slot;
  reg         job_valid = 1'b0;
  reg  [ 3:0] job_slot;
  reg  [15:0] job_tag;
  reg         job_part1;
  reg  [ 7:0] job_flags;
  reg  [ 5:0] job_expect;
  reg         desc_stray = 1'b0;
  reg         desc_axi_err = 1'b0;
  reg         ingest_err_valid = 1'b0;
  reg  [ 3:0] ingest_err_slot;
  reg  [ 7:0] ingest_err_flags;
  reg         frame_drop = 1'b0;
  reg         harq_done_valid = 1'b0;
  reg  [ 3:0] harq_done_slot;
  reg  [ 7:0] harq_done_flags;
  reg  [ 1:0] harq_stray = 2'd0;
  reg  [ 1:0] harq_axi_err = 2'd0;
  reg  [ 2:0] uci_done_valid = 3'd0;
  reg  [11:0] uci_done_slot;
  reg         tb_valid = 1'b0;
  reg  [ 3:0] tb_slot;
  reg  [63:0] tb_status;
  reg         blk_valid = 1'b0;
  reg  [ 5:0] blk_iters;
  reg         blk_early;
  reg         blk_deadline = 1'b0;
  reg         blk_capped = 1'b0;
  reg  [14:0] tb_gov = 15'd0;
  reg  [15:0] job_ring_index;
  reg         soft_done_valid = 1'b0;
  reg  [ 3:0] soft_done_slot;
  reg         soft_sent = 1'b0;
  wire [31:0] time_now;
  reg  [IDLE_W-1:0] unit_idle = {IDLE_W{1'b1}};
  wire        irq;

  pud_regs
`ifndef PUD_NETLIST
  #(
      .ENGINES  (2),
      .LLR_LANES(16),
      .Z_LANES  (384),
      .IDLE_W   (IDLE_W)
  )
`endif
  dut (
      .clk(clk), .rst_n(rst_n),
      .s_axil_awvalid(awvalid), .s_axil_awready(awready), .s_axil_awaddr(awaddr),
      .s_axil_awprot(3'd0), .s_axil_wvalid(wvalid), .s_axil_wready(wready),
      .s_axil_wdata(wdata), .s_axil_wstrb(4'hf), .s_axil_bvalid(bvalid),
      .s_axil_bready(bready), .s_axil_bresp(bresp), .s_axil_arvalid(arvalid),
      .s_axil_arready(arready), .s_axil_araddr(araddr), .s_axil_arprot(3'd0),
      .s_axil_rvalid(rvalid), .s_axil_rready(rready), .s_axil_rdata(rdata),
      .s_axil_rresp(rresp),
      .enable(enable), .quiesce(quiesce), .ring_base(ring_base), .ring_head(ring_head),
      .ring_tail(ring_tail), .fetch_issued(fetch_issued), .slot_free_valid(slot_free_valid),
      .slot_free_slot(slot_free_slot), .job_valid(job_valid), .job_slot(job_slot),
      .job_tag(job_tag), .job_part1(job_part1), .job_flags(job_flags), .job_expect(job_expect),
      .desc_stray(desc_stray), .desc_axi_err(desc_axi_err),
      .ingest_err_valid(ingest_err_valid), .ingest_err_slot(ingest_err_slot),
      .ingest_err_flags(ingest_err_flags), .frame_drop(frame_drop),
      .harq_done_valid(harq_done_valid), .harq_done_slot(harq_done_slot),
      .harq_done_flags(harq_done_flags), .harq_stray(harq_stray), .harq_axi_err(harq_axi_err),
      .uci_done_valid(uci_done_valid), .uci_done_slot(uci_done_slot), .tb_valid(tb_valid),
      .tb_slot(tb_slot), .tb_status(tb_status), .blk_valid(blk_valid), .blk_iters(blk_iters),
      .blk_early(blk_early), .blk_deadline(blk_deadline), .blk_capped(blk_capped),
      .tb_gov(tb_gov), .job_ring_index(job_ring_index), .soft_done_valid(soft_done_valid),
      .soft_done_slot(soft_done_slot), .soft_sent(soft_sent), .time_now(time_now),
      .unit_idle(unit_idle), .irq(irq)
  );

  // Both halves of a write are held, so it takes effect in this cycle
  wire write_held = rst_n && !awready && !wready;

  // Our own TIME: 0 after reset, +1 a cycle, and a write shows from the cycle
  // after it takes effect. time_now must equal it in every cycle, and a TIME
  // read returns its value in the cycle the read is accepted.
  localparam [11:0] TIME = 12'h034;
  reg [31:0] model_time = 32'd0;
  reg [31:0] time_at_accept;
  reg        time_write_seen = 1'b0;
  always @(posedge clk) begin
    if (rst_n && time_now !== model_time) begin
      $error("time_now %h, expected %h", time_now, model_time);
      errors = errors + 1;
    end
    if (rst_n && arvalid && arready && araddr == TIME) time_at_accept = model_time;
    if (!rst_n) model_time <= 32'd0;
    else if (write_held && awaddr == TIME) begin
      model_time <= wdata;
      time_write_seen = 1'b1;
    end else model_time <= model_time + 32'd1;
  end

  // Each job's ring index is a fixed function of its TAG, so a record can be checked from its word 0
  function automatic [15:0] ring_of(input [15:0] tag);
    ring_of = tag ^ 16'h5A3C;
  endfunction

  // Bus tasks with random gaps between address and data
  task automatic axil_write(input [11:0] addr, input [31:0] data);
    integer gap;
    reg aw_first;
    reg aw_take;
    reg w_take;
    gap = $urandom % 3;
    aw_first = $urandom % 2;
    @(negedge clk);
    awvalid = aw_first || gap == 0;
    awaddr = addr;
    wvalid = !aw_first || gap == 0;
    wdata = data;
    while (awvalid || wvalid || gap > 0) begin
      aw_take = awvalid && awready;
      w_take = wvalid && wready;
      @(negedge clk);
      if (aw_take) awvalid = 1'b0;
      if (w_take) wvalid = 1'b0;
      if (gap > 0) begin
        gap = gap - 1;
        if (gap == 0 && aw_first) wvalid = 1'b1;
        if (gap == 0 && !aw_first) awvalid = 1'b1;
      end
    end
    bready = 1'b1;
    while (!bvalid) @(negedge clk);
    if (bresp !== 2'b00) begin
      $error("write %h: bresp %b", addr, bresp);
      errors = errors + 1;
    end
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
    if (rresp !== 2'b00) begin
      $error("read %h: rresp %b", addr, rresp);
      errors = errors + 1;
    end
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic expect_time(input [31:0] data, input string what);
    if (data !== time_at_accept) begin
      $error("%s: TIME reads %h, expected %h", what, data, time_at_accept);
      errors = errors + 1;
    end
  endtask

  task automatic expect_reg(input [11:0] addr, input [31:0] value, input string what);
    reg [31:0] data;
    axil_read(addr, data);
    if ($test$plusargs("trace")) $display("%t %s", $time, what);
    if (data !== value) begin
      $error("%s: %h reads %h, expected %h", what, addr, data, value);
      errors = errors + 1;
    end
  endtask

  // Events are single-cycle pulses driven between clock edges
  task automatic report_job(input [3:0] slot, input [15:0] tag, input part1, input [7:0] flags,
                            input [5:0] expect_mask);
    if (!prefetched) begin
      @(negedge clk);
      fetch_issued = 1'b1;
      @(negedge clk);
      fetch_issued = 1'b0;
    end
    @(negedge clk);
    job_valid = 1'b1;
    job_slot = slot;
    job_tag = tag;
    job_part1 = part1;
    job_flags = flags;
    job_expect = expect_mask;
    job_ring_index = ring_of(tag);
    @(negedge clk);
    job_valid = 1'b0;
  endtask

  task automatic fetch;
    @(negedge clk);
    fetch_issued = 1'b1;
    @(negedge clk);
    fetch_issued = 1'b0;
  endtask

  task automatic uci_done(input integer instance_index, input [3:0] slot);
    @(negedge clk);
    uci_done_valid[instance_index] = 1'b1;
    uci_done_slot[4*instance_index+:4] = slot;
    @(negedge clk);
    uci_done_valid = 3'd0;
  endtask

  task automatic harq_done(input [3:0] slot, input [7:0] flags);
    @(negedge clk);
    harq_done_valid = 1'b1;
    harq_done_slot = slot;
    harq_done_flags = flags;
    @(negedge clk);
    harq_done_valid = 1'b0;
  endtask

  task automatic ingest_error(input [3:0] slot, input [7:0] flags);
    @(negedge clk);
    ingest_err_valid = 1'b1;
    ingest_err_slot = slot;
    ingest_err_flags = flags;
    @(negedge clk);
    ingest_err_valid = 1'b0;
  endtask

  task automatic soft_done(input [3:0] slot);
    @(negedge clk);
    soft_done_valid = 1'b1;
    soft_done_slot = slot;
    @(negedge clk);
    soft_done_valid = 1'b0;
  endtask

  task automatic tb_done(input [3:0] slot, input [63:0] status, input [14:0] gov = 15'd0);
    @(negedge clk);
    tb_valid = 1'b1;
    tb_slot = slot;
    tb_status = status;
    tb_gov = gov;
    @(negedge clk);
    tb_valid = 1'b0;
    tb_gov = 15'h7FFF;
  endtask

  reg prefetched = 1'b0;

  // Slot releases seen
  integer frees = 0;
  reg [3:0] last_free;
  always @(posedge clk) begin
    if (rst_n && slot_free_valid) begin
      frees = frees + 1;
      last_free = slot_free_slot;
    end
  end

  // Word 3 holds the ring index and, for a job with a TB, its governor summary
  task automatic expect_record(input [31:0] w0, input [31:0] w1, input [31:0] w2,
                               input string what, input [14:0] gov = 15'd0);
    expect_reg(12'h040, w0, {what, " word 0"});
    expect_reg(12'h044, w1, {what, " word 1"});
    expect_reg(12'h048, w2, {what, " word 2"});
    expect_reg(12'h04C, {1'b0, gov, ring_of(w0[15:0])}, {what, " word 3"});
  endtask

  localparam [11:0] ID = 12'h000, BUILD = 12'h004, CTRL = 12'h008, STATUS = 12'h00C;
  localparam [11:0] IRQ_STATUS = 12'h010, IRQ_ENABLE = 12'h014, BASE_LO = 12'h018;
  localparam [11:0] BASE_HI = 12'h01C, SIZE = 12'h020, TAIL = 12'h024, HEAD = 12'h028;
  localparam [11:0] LEVEL = 12'h02C, POP = 12'h030, STAT_CLEAR = 12'h05C;
  localparam [11:0] STAT_JOBS = 12'h060, STAT_BLOCKS = 12'h064, STAT_CRC_FAIL = 12'h068;
  localparam [11:0] STAT_ITERS = 12'h06C, STAT_EARLY = 12'h070, STAT_FRAME = 12'h074;
  localparam [11:0] STAT_DESC = 12'h078, STAT_AXI = 12'h07C, STAT_STRAY = 12'h080;
  localparam [11:0] STAT_LATE = 12'h084, STAT_CAPPED = 12'h088, STAT_DL_STOP = 12'h08C;
  localparam [11:0] STAT_SOFT = 12'h090;
  localparam STAT_COUNT = 13;
  localparam REGS_SEEN = 37;

  // Read-only registers, the unmapped offsets 0x038, 0x03C, 0x050 to 0x058,
  // 0x094 and 0xFFC, and offsets one byte past CTRL, IRQ_STATUS, COMP_POP,
  // STAT_CLEAR and TIME
  localparam [11:0] ignored_writes[27] = '{
      12'h000, 12'h004, 12'h00C, 12'h028, 12'h02C, 12'h040, 12'h044, 12'h048, 12'h04C,
      12'h060, 12'h06C, 12'h080, 12'h084, 12'h088, 12'h08C, 12'h038, 12'h03C, 12'h050,
      12'h058, 12'h094, 12'hFFC, 12'h009, 12'h011, 12'h031, 12'h05D, 12'h026, 12'h035
  };
  localparam [11:0] zero_reads[8] = '{
      12'h030, 12'h05C, 12'h038, 12'h094, 12'h009, 12'h001, 12'h062, 12'hFFF
  };

  initial begin
    reg [31:0] data;
    reg [63:0] status;
    reg [31:0] snapshot[REGS_SEEN];
    reg [31:0] time_read;
    integer k;

    // An access waits through reset and completes in the first cycle after it
    repeat (3) @(posedge clk);
    @(negedge clk);
    arvalid = 1'b1;
    araddr = ID;
    rready = 1'b1;
    @(posedge clk);
    if (arready || rvalid) begin
      $error("read accepted during reset");
      errors = errors + 1;
    end
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    if (!arready) begin
      $error("read not accepted in the first cycle after reset");
      errors = errors + 1;
    end
    @(negedge clk);
    arvalid = 1'b0;
    if (!rvalid || rdata !== 32'h5055_4401) begin
      $error("first read after reset: rvalid %b rdata %h", rvalid, rdata);
      errors = errors + 1;
    end
    @(negedge clk);
    rready = 1'b0;

    // Reset values
    expect_reg(ID, 32'h5055_4401, "ID");
    expect_reg(BUILD, {7'd0, 9'd384, 3'd0, 5'd16, 4'd0, 4'd2}, "BUILD");
    expect_reg(CTRL, 32'd0, "CTRL");
    expect_reg(STATUS, 32'h1, "STATUS");
    expect_reg(IRQ_STATUS, 32'd0, "IRQ_STATUS");
    expect_reg(IRQ_ENABLE, 32'd0, "IRQ_ENABLE");
    expect_reg(BASE_LO, 32'd0, "RING_BASE_LO");
    expect_reg(BASE_HI, 32'd0, "RING_BASE_HI");
    expect_reg(SIZE, 32'd0, "RING_SIZE");
    expect_reg(TAIL, 32'd0, "RING_TAIL");
    expect_reg(HEAD, 32'd0, "RING_HEAD");
    expect_reg(LEVEL, 32'd0, "COMP_LEVEL");
    for (k = 0; k < 4; k = k + 1) expect_reg(12'h040 + 4 * k, 32'd0, "COMP_DATA empty");
    for (k = 0; k < STAT_COUNT; k = k + 1) expect_reg(STAT_JOBS + 4 * k, 32'd0, "statistics");
    axil_read(TIME, time_read);
    expect_time(time_read, "TIME after reset");
    expect_reg(12'h038, 32'd0, "hole");
    expect_reg(12'h0FC, 32'd0, "hole");
    expect_reg(12'hFFC, 32'd0, "hole");

    // Ring registers, reserved bits and write locks
    axil_write(BASE_LO, 32'hFFFF_FFFF);
    axil_write(BASE_HI, 32'hFFFF_FF5A);
    axil_write(SIZE, 32'hABCD_0005);
    expect_reg(BASE_LO, 32'hFFFF_FE00, "RING_BASE_LO write");
    expect_reg(BASE_HI, 32'h0000_005A, "RING_BASE_HI write");
    expect_reg(SIZE, 32'h0000_0005, "RING_SIZE write");
    if (ring_base !== 40'h5A_FFFF_FE00) begin
      $error("ring_base %h", ring_base);
      errors = errors + 1;
    end
    axil_write(TAIL, 32'd5);
    expect_reg(TAIL, 32'd0, "RING_TAIL at RING_SIZE is ignored");
    axil_write(TAIL, 32'd4);
    expect_reg(TAIL, 32'd4, "RING_TAIL write");
    axil_write(CTRL, 32'hFFFF_FFFD);
    expect_reg(CTRL, 32'h1, "CTRL write");
    axil_write(SIZE, 32'd9);
    axil_write(BASE_LO, 32'd0);
    expect_reg(SIZE, 32'd5, "RING_SIZE locked while enabled");
    expect_reg(BASE_LO, 32'hFFFF_FE00, "RING_BASE_LO locked while enabled");
    for (k = 0; k < 6; k = k + 1) fetch;
    expect_reg(HEAD, 32'd1, "RING_HEAD wraps at RING_SIZE");
    expect_reg(STATUS, {23'd0, 5'd6, 4'd0}, "STATUS with jobs in flight");

    // Setting ENABLE again resumes fetching at RING_HEAD, which a clear leaves alone
    axil_write(CTRL, 32'd0);
    expect_reg(HEAD, 32'd1, "RING_HEAD kept while fetching is disabled");
    if (enable !== 1'b0 || ring_head !== 16'd1 || ring_tail !== 16'd4) begin
      $error("disabled: enable %b, ring_head %0d, ring_tail %0d", enable, ring_head, ring_tail);
      errors = errors + 1;
    end
    axil_write(CTRL, 32'd1);
    expect_reg(HEAD, 32'd1, "RING_HEAD kept when fetching is enabled again");
    expect_reg(TAIL, 32'd4, "RING_TAIL kept when fetching is enabled again");
    if (enable !== 1'b1 || ring_head !== 16'd1 || ring_tail !== 16'd4) begin
      $error("enabled again: enable %b, ring_head %0d, ring_tail %0d", enable, ring_head,
             ring_tail);
      errors = errors + 1;
    end
    axil_write(CTRL, 32'd0);
    axil_write(SIZE, 32'd7);
    expect_reg(SIZE, 32'd5, "RING_SIZE locked while not idle");

    // The six fetched jobs complete at once with nothing expected
    prefetched = 1'b1;
    for (k = 0; k < 6; k = k + 1) report_job(4'(k), 16'(16'h0A00 + k), 1'b0, 8'd0, 4'd0);
    prefetched = 1'b0;
    repeat (2) @(posedge clk);
    expect_reg(LEVEL, 32'd6, "six records");
    expect_record({5'd0, 1'b0, 1'b0, 1'b0, 8'd0, 16'h0A00}, 32'd0, 32'd0, "first ring job");

    // Writes to read-only, unmapped and unaligned offsets get OKAY and change
    // nothing, so every register reads the same afterwards
    // TIME counts on, so it is checked against our own count instead
    time_write_seen = 1'b0;
    for (k = 0; k < REGS_SEEN; k = k + 1) axil_read(12'(4 * k), snapshot[k]);
    foreach (ignored_writes[k]) axil_write(ignored_writes[k], 32'hFFFF_FFFF);
    for (k = 0; k < REGS_SEEN; k = k + 1) begin
      if (12'(4 * k) == TIME) begin
        axil_read(TIME, time_read);
        expect_time(time_read, "TIME after ignored writes");
      end else begin
        expect_reg(12'(4 * k), snapshot[k], "after ignored writes");
      end
    end
    if (time_write_seen) begin
      $error("an ignored write reached TIME");
      errors = errors + 1;
    end
    expect_reg(LEVEL, 32'd6, "no pop by a write to COMP_DATA or an unaligned COMP_POP");
    expect_reg(IRQ_STATUS, 32'h1, "no clear by an unaligned IRQ_STATUS write");
    if (enable !== 1'b0 || quiesce !== 1'b0 || ring_head !== 16'd1) begin
      $error("ignored writes: enable %b, quiesce %b, ring_head %0d", enable, quiesce, ring_head);
      errors = errors + 1;
    end

    // Write-only, unmapped and unaligned offsets read as 0
    foreach (zero_reads[k]) expect_reg(zero_reads[k], 32'd0, "reads as 0");
    for (k = 0; k < 6; k = k + 1) axil_write(POP, 32'h1);
    expect_reg(STATUS, 32'h1, "STATUS idle again");
    axil_write(SIZE, 32'd7);
    expect_reg(SIZE, 32'd7, "RING_SIZE written while idle and disabled");
    expect_reg(HEAD, 32'd0, "RING_SIZE write clears RING_HEAD");
    expect_reg(TAIL, 32'd0, "RING_SIZE write clears RING_TAIL");

    // A tail at or past a smaller new size is cleared too, and a base write
    // moves neither index
    axil_write(TAIL, 32'd6);
    axil_write(BASE_LO, 32'h0000_4200);
    expect_reg(TAIL, 32'd6, "RING_TAIL kept by a RING_BASE_LO write");
    expect_reg(HEAD, 32'd0, "RING_HEAD kept by a RING_BASE_LO write");
    axil_write(SIZE, 32'd3);
    expect_reg(TAIL, 32'd0, "RING_TAIL cleared by a smaller RING_SIZE");
    if (ring_head !== 16'd0 || ring_tail !== 16'd0 || ring_base !== 40'h5A_0000_4200) begin
      $error("after RING_SIZE: ring_head %0d, ring_tail %0d, ring_base %h", ring_head, ring_tail,
             ring_base);
      errors = errors + 1;
    end
    axil_write(SIZE, 32'd7);
    frees = 0;

    // Ring order, where the older job waits for every part and the younger is complete first
    axil_write(IRQ_ENABLE, 32'hF);
    report_job(4'd6, 16'h1111, 1'b0, 8'd0, 4'b1011);
    report_job(4'd7, 16'h2222, 1'b1, 8'd0, 4'b0011);
    uci_done(0, 4'd7);
    uci_done(1, 4'd7);
    uci_done(0, 4'd6);
    uci_done(1, 4'd6);
    repeat (3) @(posedge clk);
    expect_reg(LEVEL, 32'd0, "no record before every part reported");
    status = 64'd0;
    status[0] = 1'b1;
    status[15:8] = 8'd2;
    status[23:16] = 8'd3;
    status[29:24] = 6'd17;
    status[39:32] = 8'd1;
    status[55:40] = 16'd40;
    tb_done(4'd6, status);
    repeat (3) @(posedge clk);
    expect_reg(LEVEL, 32'd2, "both records after the TB status");
    expect_record({5'd0, 1'b0, 1'b1, 1'b1, 8'd0, 16'h1111}, {8'd1, 2'd0, 6'd17, 8'd2, 8'd3},
                  {16'd0, 16'd40}, "job 0");
    if (frees != 2 || last_free !== 4'd7) begin
      $error("slot releases %0d, last %0d", frees, last_free);
      errors = errors + 1;
    end
    expect_reg(IRQ_STATUS, 32'h1, "COMPLETION interrupt");
    if (!irq) begin
      $error("irq low with COMPLETION enabled");
      errors = errors + 1;
    end
    axil_write(POP, 32'h1);
    expect_record({5'd0, 1'b1, 1'b0, 1'b0, 8'd0, 16'h2222}, 32'd0, 32'd0, "job 1");
    axil_write(POP, 32'h1);
    axil_write(POP, 32'h1);
    expect_reg(LEVEL, 32'd0, "pop of an empty FIFO is ignored");
    axil_write(IRQ_STATUS, 32'h1);
    expect_reg(IRQ_STATUS, 32'h0, "RW1C clear");

    // Error flags from every source, and TB ABORT; the TB status comes first and
    // the record waits for the late HARQ report
    report_job(4'd8, 16'h3333, 1'b0, 8'd0, 5'b11000);
    ingest_error(4'd8, 8'h02);
    status = 64'd0;
    status[1] = 1'b1;
    tb_done(4'd8, status);
    repeat (20) @(posedge clk);
    expect_reg(LEVEL, 32'd0, "record waits for the HARQ report");
    harq_done(4'd8, 8'h04);
    report_job(4'd9, 16'h4444, 1'b0, 8'h01, 4'b0000);
    report_job(4'd10, 16'h5555, 1'b0, 8'h08, 4'b0000);
    repeat (3) @(posedge clk);
    expect_record({5'd0, 1'b0, 1'b1, 1'b0, 8'h16, 16'h3333}, 32'd0, 32'd0, "job 2 flags");
    axil_write(POP, 32'h1);
    expect_record({5'd0, 1'b0, 1'b0, 1'b0, 8'h01, 16'h4444}, 32'd0, 32'd0, "job 3 DESC");
    axil_write(POP, 32'h1);
    expect_record({5'd0, 1'b0, 1'b0, 1'b0, 8'h08, 16'h5555}, 32'd0, 32'd0, "job 4 DESC_AXI");
    axil_write(POP, 32'h1);
    expect_reg(IRQ_STATUS, 32'h3, "COMPLETION and ERROR");
    expect_reg(STAT_JOBS, 32'd11, "STAT_JOBS");
    expect_reg(STAT_CRC_FAIL, 32'd1, "STAT_CRC_FAIL");
    expect_reg(STAT_DESC, 32'd1, "STAT_DESC_ERR");
    expect_reg(STAT_FRAME, 32'd1, "STAT_FRAME_ERR");

    // Events for a slot with no job in flight are dropped
`ifndef PUD_NETLIST
    dut.u_regs_chk.stale_allowed = 1'b1;
`endif
    harq_done(4'd11, 8'h04);
    ingest_error(4'd11, 8'h02);
    uci_done(0, 4'd11);
    status = 64'd0;
    status[0] = 1'b1;
    tb_done(4'd11, status);
    @(negedge clk);
`ifndef PUD_NETLIST
    dut.u_regs_chk.stale_allowed = 1'b0;
`endif
    report_job(4'd11, 16'h8888, 1'b0, 8'd0, 5'b10001);
    repeat (5) @(posedge clk);
    expect_reg(LEVEL, 32'd0, "stale ACK and HARQ events do not count");
    uci_done(0, 4'd11);
    repeat (5) @(posedge clk);
    expect_reg(LEVEL, 32'd0, "record still waits for its HARQ report");
    harq_done(4'd11, 8'd0);
    repeat (2) @(posedge clk);
    expect_reg(LEVEL, 32'd1, "record after its own HARQ report");
    expect_record({5'd0, 1'b0, 1'b0, 1'b0, 8'h00, 16'h8888}, 32'd0, 32'd0, "stale flags dropped");
    axil_write(POP, 32'h1);

    // An event and a clearing write in one cycle leave the bit set
    fork
      axil_write(IRQ_STATUS, 32'hF);
      begin
        while (!write_held) @(negedge clk);
        desc_stray = 1'b1;
        @(negedge clk);
        desc_stray = 1'b0;
      end
    join
    expect_reg(IRQ_STATUS, 32'h4, "STRAY set by an event meeting the clear");
    axil_write(IRQ_STATUS, 32'h4);
    expect_reg(IRQ_STATUS, 32'h0, "STRAY cleared");

    // Block statistics, AXI errors, strays and frame drops
    @(negedge clk);
    blk_valid = 1'b1;
    blk_iters = 6'd9;
    blk_early = 1'b1;
    desc_axi_err = 1'b1;
    harq_axi_err = 2'd1;
    harq_stray = 2'd2;
    frame_drop = 1'b1;
    @(negedge clk);
    blk_valid = 1'b0;
    desc_axi_err = 1'b0;
    harq_axi_err = 2'd0;
    harq_stray = 2'd0;
    frame_drop = 1'b0;
    expect_reg(STAT_BLOCKS, 32'd1, "STAT_BLOCKS");
    expect_reg(STAT_ITERS, 32'd9, "STAT_ITERS");
    expect_reg(STAT_EARLY, 32'd1, "STAT_EARLY_STOP");
    expect_reg(STAT_AXI, 32'd2, "STAT_AXI_ERR");
    expect_reg(STAT_STRAY, 32'd3, "STAT_STRAY");
    expect_reg(STAT_FRAME, 32'd2, "STAT_FRAME_ERR with a drop");

    // Saturation, from a counter preset near the top; a netlist has no
    // counter to preset, and counting there takes 2^26 blocks
`ifndef PUD_NETLIST
    @(negedge clk);
    dut.stat_reg[3] = 32'hFFFF_FFF0;
    blk_valid = 1'b1;
    blk_iters = 6'd63;
    @(negedge clk);
    blk_valid = 1'b0;
    expect_reg(STAT_ITERS, 32'hFFFF_FFFF, "STAT_ITERS saturates");
`endif

    // A clear meeting an increment leaves the counter at 0
    fork
      axil_write(STAT_CLEAR, 32'h1);
      begin
        while (!write_held) @(negedge clk);
        blk_valid = 1'b1;
        blk_iters = 6'd5;
        @(negedge clk);
        blk_valid = 1'b0;
      end
    join
    for (k = 0; k < STAT_COUNT; k = k + 1) expect_reg(STAT_JOBS + 4 * k, 32'd0, "after STAT_CLEAR");

    // With the FIFO full the 17th job waits for a pop
    for (k = 0; k < 17; k = k + 1) report_job(4'(12 + k), 16'(16'h100 + k), 1'b0, 8'd0, 4'd0);
    repeat (3) @(posedge clk);
    expect_reg(LEVEL, 32'd16, "FIFO full");
    expect_reg(STAT_JOBS, 32'd16, "16 records written");
    expect_reg(12'h040, 32'h0000_0100, "head of the full FIFO");
    axil_write(POP, 32'h1);
    repeat (2) @(posedge clk);
    expect_reg(LEVEL, 32'd16, "record entered while one was popped");
    expect_reg(12'h040, 32'h0000_0101, "next head");

    // A COMP_DATA read meeting the pop returns the record before it
    fork
      axil_write(POP, 32'h1);
      begin
        while (!write_held) @(negedge clk);
        araddr = 12'h040;
        arvalid = 1'b1;
        rready = 1'b1;
        @(posedge clk);
        @(negedge clk);
        arvalid = 1'b0;
        if (rdata !== 32'h0000_0101) begin
          $error("COMP_DATA0 read with the pop: %h", rdata);
          errors = errors + 1;
        end
        @(negedge clk);
        rready = 1'b0;
      end
    join
    expect_reg(12'h040, 32'h0000_0102, "head after the pop");
    for (k = 0; k < 15; k = k + 1) axil_write(POP, 32'h1);
    expect_reg(LEVEL, 32'd0, "FIFO drained");

    // Quiesce with two jobs whose parts never arrive
    report_job(4'd13, 16'h6666, 1'b0, 8'd0, 5'b00001);
    report_job(4'd14, 16'h7777, 1'b0, 8'd0, 5'b11000);
    unit_idle = {IDLE_W{1'b1}} >> 1;
    axil_write(IRQ_STATUS, 32'hF);
    axil_write(CTRL, 32'h2);
    repeat (5) @(posedge clk);
    expect_reg(LEVEL, 32'd0, "no forced completion while a unit is busy");
    expect_reg(STATUS, {23'd0, 5'd2, 4'd0}, "STATUS busy while quiescing");
    unit_idle = {IDLE_W{1'b1}};
    repeat (5) @(posedge clk);
    expect_reg(LEVEL, 32'd2, "jobs in flight complete on quiesce");
    expect_record({5'd0, 1'b0, 1'b0, 1'b0, 8'h10, 16'h6666}, 32'd0, 32'd0, "aborted job");
    expect_reg(STATUS, 32'h3, "STATUS quiesced");
    expect_reg(IRQ_STATUS, 32'hB, "QUIESCED interrupt");
    axil_write(IRQ_ENABLE, 32'h0);
    if (irq) begin
      $error("irq high with every source masked");
      errors = errors + 1;
    end

    // Reset in the middle of activity clears everything
    fork
      axil_write(CTRL, 32'h1);
      begin
        repeat (1) @(negedge clk);
        rst_n = 1'b0;
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
      end
    join_any
    disable fork;
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b0;
    repeat (2) @(posedge clk);
    expect_reg(CTRL, 32'd0, "CTRL after reset");
    expect_reg(LEVEL, 32'd0, "FIFO after reset");
    expect_reg(IRQ_STATUS, 32'd0, "IRQ_STATUS after reset");
    expect_reg(SIZE, 32'd0, "RING_SIZE after reset");
    axil_read(TIME, time_read);
    expect_time(time_read, "TIME after a reset in traffic");

    // TIME written, read in the cycle a write takes effect, read the cycle after, and wrapping
    axil_write(TIME, 32'h1234_5678);
    axil_read(TIME, time_read);
    expect_time(time_read, "TIME after a write");
    fork
      axil_write(TIME, 32'hFFFF_FFF0);
      begin
        while (!write_held) @(negedge clk);
        araddr = TIME;
        arvalid = 1'b1;
        rready = 1'b1;
        @(posedge clk);
        @(negedge clk);
        arvalid = 1'b0;
        time_read = rdata;
        @(negedge clk);
        rready = 1'b0;
      end
    join
    expect_time(time_read, "TIME read meeting its write");
    if (time_read === 32'hFFFF_FFF0) begin
      $error("TIME read meeting its write returned the new value");
      errors = errors + 1;
    end
    fork
      axil_write(TIME, 32'hFFFF_FFFD);
      begin
        while (!write_held) @(negedge clk);
        @(negedge clk);
        araddr = TIME;
        arvalid = 1'b1;
        rready = 1'b1;
        @(posedge clk);
        @(negedge clk);
        arvalid = 1'b0;
        time_read = rdata;
        @(negedge clk);
        rready = 1'b0;
      end
    join
    if (time_read !== 32'hFFFF_FFFD) begin
      $error("TIME read the cycle after its write: %h, expected fffffffd", time_read);
      errors = errors + 1;
    end
    repeat (4) @(posedge clk);
    axil_read(TIME, time_read);
    expect_time(time_read, "TIME after the wrap");
    if (time_read > 32'd64) begin
      $error("TIME did not wrap: %h", time_read);
      errors = errors + 1;
    end

    // Word 3 and the governor counters. LATE counts per record, and capped
    // blocks and deadline stops per retired block.
    status = 64'd0;
    status[0] = 1'b1;
    status[23:16] = 8'd2;
    report_job(4'd0, 16'hC001, 1'b0, 8'd0, 5'b11000);
    tb_done(4'd0, status, {1'b1, 6'd3, 8'd2});
    harq_done(4'd0, 8'd0);
    report_job(4'd1, 16'hC002, 1'b0, 8'd0, 5'b11000);
    tb_done(4'd1, status, {1'b0, 6'd5, 8'd1});
    harq_done(4'd1, 8'd0);
    report_job(4'd2, 16'hC003, 1'b0, 8'h01, 5'b00000);
    report_job(4'd3, 16'hC004, 1'b1, 8'd0, 5'b00001);
    uci_done(0, 4'd3);
    @(negedge clk);
    blk_valid = 1'b1;
    blk_iters = 6'd4;
    blk_early = 1'b0;
    blk_capped = 1'b1;
    @(negedge clk);
    blk_deadline = 1'b1;
    @(negedge clk);
    blk_valid = 1'b0;
    @(negedge clk);
    blk_valid = 1'b0;
    blk_capped = 1'b0;
    blk_deadline = 1'b0;
    repeat (3) @(posedge clk);
    expect_reg(LEVEL, 32'd4, "governed records");
    expect_record({5'd0, 1'b0, 1'b1, 1'b1, 8'd0, 16'hC001}, {8'd0, 2'd0, 6'd0, 8'd0, 8'd2},
                  32'd0, "late job", {1'b1, 6'd3, 8'd2});
    axil_write(POP, 32'h1);
    expect_record({5'd0, 1'b0, 1'b1, 1'b1, 8'd0, 16'hC002}, {8'd0, 2'd0, 6'd0, 8'd0, 8'd2},
                  32'd0, "job on time", {1'b0, 6'd5, 8'd1});
    axil_write(POP, 32'h1);
    expect_record({5'd0, 1'b0, 1'b0, 1'b0, 8'h01, 16'hC003}, 32'd0, 32'd0, "rejected job");
    axil_write(POP, 32'h1);
    expect_record({5'd0, 1'b1, 1'b0, 1'b0, 8'h00, 16'hC004}, 32'd0, 32'd0, "job without a TB");
    axil_write(POP, 32'h1);
    expect_reg(STAT_LATE, 32'd1, "STAT_LATE");
    expect_reg(STAT_CAPPED, 32'd2, "STAT_CAPPED");
    expect_reg(STAT_DL_STOP, 32'd1, "STAT_DL_STOP");

    // A LATE TB status for a slot with no job in flight reaches neither a record nor the count
`ifndef PUD_NETLIST
    dut.u_regs_chk.stale_allowed = 1'b1;
`endif
    tb_done(4'd4, status, {1'b1, 6'd1, 8'd1});
    @(negedge clk);
`ifndef PUD_NETLIST
    dut.u_regs_chk.stale_allowed = 1'b0;
`endif
    repeat (3) @(posedge clk);
    expect_reg(LEVEL, 32'd0, "no record for a stale TB status");
    expect_reg(STAT_LATE, 32'd1, "STAT_LATE after a stale TB status");

`ifndef PUD_NETLIST
    @(negedge clk);
    dut.stat_reg[10] = 32'hFFFF_FFFF;
    blk_valid = 1'b1;
    blk_capped = 1'b1;
    @(negedge clk);
    blk_valid = 1'b0;
    blk_capped = 1'b0;
    expect_reg(STAT_CAPPED, 32'hFFFF_FFFF, "STAT_CAPPED saturates");
`endif

    // STAT_CLEAR in the cycle a LATE record is written and blocks retire, all
    // on a write whose address and data come together
    report_job(4'd4, 16'hC005, 1'b0, 8'd0, 5'b01000);
    @(negedge clk);
    awvalid = 1'b1;
    awaddr = STAT_CLEAR;
    wvalid = 1'b1;
    wdata = 32'h1;
    tb_valid = 1'b1;
    tb_slot = 4'd4;
    tb_status = status;
    tb_gov = {1'b1, 6'd2, 8'd1};
    @(negedge clk);
    awvalid = 1'b0;
    wvalid = 1'b0;
    tb_valid = 1'b0;
    if (!write_held) begin
      $error("STAT_CLEAR did not take effect with the record");
      errors = errors + 1;
    end
`ifndef PUD_NETLIST
    if (dut.u_comp.write !== 1'b1) begin
      $error("the LATE record was not written in the cycle of STAT_CLEAR");
      errors = errors + 1;
    end
`endif
    blk_valid = 1'b1;
    blk_capped = 1'b1;
    blk_deadline = 1'b1;
    @(negedge clk);
    blk_valid = 1'b0;
    blk_capped = 1'b0;
    blk_deadline = 1'b0;
    bready = 1'b1;
    while (!bvalid) @(negedge clk);
    @(negedge clk);
    bready = 1'b0;
    for (k = 0; k < STAT_COUNT; k = k + 1) begin
      expect_reg(STAT_JOBS + 4 * k, 32'd0, "STAT_CLEAR meeting a LATE record and retiring blocks");
    end
    expect_record({5'd0, 1'b0, 1'b1, 1'b1, 8'd0, 16'hC005}, {8'd0, 2'd0, 6'd0, 8'd0, 8'd2},
                  32'd0, "record met by STAT_CLEAR", {1'b1, 6'd2, 8'd1});

    // A job with SOFT waits for its soft report after its TB status and HARQ
    // report. A soft report for a slot with no job in flight is dropped, and
    // STAT_SOFT counts every packet sent whole, two in consecutive cycles
    // included, with STAT_CLEAR winning over an increment in its own cycle.
    axil_write(POP, 32'h1);
    report_job(4'd5, 16'hC006, 1'b0, 8'd0, 6'b111000);
    report_job(4'd6, 16'hC007, 1'b0, 8'd0, 6'b011000);
    tb_done(4'd6, status);
    harq_done(4'd6, 8'd0);
    tb_done(4'd5, status);
    harq_done(4'd5, 8'd0);
    repeat (4) @(posedge clk);
    expect_reg(LEVEL, 32'd0, "SOFT job waits for its soft report");
    soft_done(4'd5);
    repeat (3) @(posedge clk);
    expect_reg(LEVEL, 32'd2, "SOFT job and the job behind it written after the soft report");
    expect_record({5'd0, 1'b0, 1'b1, 1'b1, 8'd0, 16'hC006}, {8'd0, 2'd0, 6'd0, 8'd0, 8'd2},
                  32'd0, "SOFT job");
    axil_write(POP, 32'h1);
    axil_write(POP, 32'h1);
`ifndef PUD_NETLIST
    dut.u_regs_chk.stale_allowed = 1'b1;
`endif
    report_job(4'd7, 16'hC008, 1'b0, 8'd0, 6'b111000);
    soft_done(4'd8);
    tb_done(4'd7, status);
    harq_done(4'd7, 8'd0);
`ifndef PUD_NETLIST
    dut.u_regs_chk.stale_allowed = 1'b0;
`endif
    repeat (4) @(posedge clk);
    expect_reg(LEVEL, 32'd0, "a soft report of another slot completes nothing");
    @(negedge clk);
    soft_sent = 1'b1;
    @(negedge clk);
    @(negedge clk);
    soft_sent = 1'b0;
    @(negedge clk);
    soft_sent = 1'b1;
    soft_done_valid = 1'b1;
    soft_done_slot = 4'd7;
    @(negedge clk);
    soft_sent = 1'b0;
    soft_done_valid = 1'b0;
    repeat (3) @(posedge clk);
    expect_reg(STAT_SOFT, 32'd3, "STAT_SOFT");
    expect_reg(LEVEL, 32'd1, "SOFT job written on its soft report");
    axil_write(POP, 32'h1);
    @(negedge clk);
    awvalid = 1'b1;
    awaddr = STAT_CLEAR;
    wvalid = 1'b1;
    wdata = 32'h1;
    soft_sent = 1'b1;
    @(negedge clk);
    awvalid = 1'b0;
    wvalid = 1'b0;
    soft_sent = 1'b0;
    if (!write_held) begin
      $error("STAT_CLEAR did not take effect with the soft packet");
      errors = errors + 1;
    end
    bready = 1'b1;
    while (!bvalid) @(negedge clk);
    @(negedge clk);
    bready = 1'b0;
    expect_reg(STAT_SOFT, 32'd0, "STAT_CLEAR meeting a soft packet");
`ifndef PUD_NETLIST
    @(negedge clk);
    dut.stat_reg[12] = 32'hFFFF_FFFE;
    soft_sent = 1'b1;
    @(negedge clk);
    @(negedge clk);
    soft_sent = 1'b0;
    expect_reg(STAT_SOFT, 32'hFFFF_FFFF, "STAT_SOFT saturates");
`endif

    if (errors == 0) $display("PASS tb_regs");
    else $error("FAIL tb_regs: %0d errors", errors);
    $finish;
  end

  initial begin
    #200000;
    $error("tb_regs timed out");
    $finish;
  end

endmodule
