// HARQ write-back issue: whole bursts under one write ID, in combine order
//
// An AW is raised only once every line of its burst is queued, so a burst
// never waits on the rate recovery. Every write uses the same ID, which keeps
// writes to one region in job order and lets B responses retire blocks in
// order. A burst whose lines are all untouched is dropped without an AW.
// Park ring copies have a line queue of their own, and a burst that overlaps
// a pinned region waits at the AW stage until the pin is released.
module pud_harq_wr #(
    parameter ADDR_W = 40,
    parameter ID_W = 5,
    parameter BURST_W = 4,
    parameter LINE_W = 256,
    parameter LINE_BYTES_W = 5,
    parameter WQ_DEPTH = 40,
    parameter CMD_DEPTH = 4,
    parameter COMP_DEPTH = 32,
    parameter CP_DEPTH = 32,
    parameter SLOTS = 16
) (
    input wire clk,
    input wire rst_n,
    input wire quiesce,

    // combined lines and burst commands
    input  wire              wl_push,
    input  wire [LINE_W-1:0] wl_data,
    input  wire [       1:0] wl_strobe,
    output wire              wl_free,
    input  wire              cmd_push,
    input  wire [ADDR_W-1:0] cmd_addr,
    input  wire [ BURST_W:0] cmd_beats,
    input  wire              cmd_drop,
    input  wire              cmd_block_last,
    input  wire              cmd_error,
    input  wire              cmd_copy,
    input  wire [ SLOTS-1:0] cmd_pins,
    output wire              cmd_free,
    input  wire              cp_push,
    input  wire [LINE_W-1:0] cp_data,
    output wire              cp_free,
    input  wire [ SLOTS-1:0] pin_active,

    // AW, W and B channels
    output wire                m_axi_awvalid,
    input  wire                m_axi_awready,
    output wire [    ID_W-1:0] m_axi_awid,
    output wire [  ADDR_W-1:0] m_axi_awaddr,
    output wire [         7:0] m_axi_awlen,
    output wire [         2:0] m_axi_awsize,
    output wire [         1:0] m_axi_awburst,
    output wire                m_axi_wvalid,
    input  wire                m_axi_wready,
    output wire [  LINE_W-1:0] m_axi_wdata,
    output wire [LINE_W/8-1:0] m_axi_wstrb,
    output wire                m_axi_wlast,
    input  wire                m_axi_bvalid,
    output wire                m_axi_bready,
    input  wire [    ID_W-1:0] m_axi_bid,
    // Only the error bit of bresp counts
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [         1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */

    // block retirement
    output wire retire,
    output wire retire_error,

    input  wire r_stray,
    output wire b_stray,
    output wire busy,
    output wire pending
);

  localparam [ID_W-1:0] WRITE_ID = {ID_W{1'b0}};
  localparam [2:0] BEAT_SIZE = LINE_BYTES_W;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam CMD_W = ADDR_W + BURST_W + 5 + SLOTS;
  localparam WCMD_W = BURST_W + 2;
  localparam CP_LEVEL_W = $clog2(CP_DEPTH + 1);
  localparam COMP_W = 3;
  localparam COMP_LEVEL_W = $clog2(COMP_DEPTH + 1);
  localparam WQ_LEVEL_W = $clog2(WQ_DEPTH + 1);
  localparam CMD_LEVEL_W = $clog2(CMD_DEPTH + 1);

  wire [ WQ_LEVEL_W-1:0] wl_level_unused;
  wire [CMD_LEVEL_W-1:0] cmd_level_unused;
  localparam OUT_W = LINE_W + LINE_W / 8 + 1;

  // Line queue
  wire wq_valid;
  wire wq_pop;
  wire [LINE_W-1:0] wq_data;
  wire [1:0] wq_strobe;
  wire wq_ready_unused;

  pud_harq_lineq #(
      .WIDTH(LINE_W + 2),
      .DEPTH(WQ_DEPTH)
  ) u_line_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(wl_push),
      .s_ready(wq_ready_unused),
      .s_data ({wl_strobe, wl_data}),
      .m_valid(wq_valid),
      .m_ready(wq_pop),
      .m_data ({wq_strobe, wq_data}),
      .level  (wl_level_unused)
  );

  // Park ring copy queue
  wire cq_valid;
  wire cq_pop;
  wire [LINE_W-1:0] cq_data;
  wire cq_ready_unused;
  wire [CP_LEVEL_W-1:0] cq_level_unused;

  pud_harq_lineq #(
      .WIDTH(LINE_W),
      .DEPTH(CP_DEPTH)
  ) u_copy_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(cp_push),
      .s_ready(cq_ready_unused),
      .s_data (cp_data),
      .m_valid(cq_valid),
      .m_ready(cq_pop),
      .m_data (cq_data),
      .level  (cq_level_unused)
  );

  // Burst commands
  wire cmd_valid;
  wire cmd_pop;
  wire [ADDR_W-1:0] head_addr;
  wire [BURST_W:0] head_beats;
  wire head_drop;
  wire head_block_last;
  wire head_error;
  wire head_copy;
  wire [SLOTS-1:0] head_pins;
  wire cmd_ready_unused;

  pud_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(cmd_push),
      .s_ready(cmd_ready_unused),
      .s_data({cmd_pins, cmd_copy, cmd_addr, cmd_beats, cmd_drop, cmd_block_last, cmd_error}),
      .m_valid(cmd_valid),
      .m_ready(cmd_pop),
      .m_data({
        head_pins, head_copy, head_addr, head_beats, head_drop, head_block_last, head_error
      }),
      .level(cmd_level_unused)
  );

  // Under quiesce every burst without an AW is dropped like an untouched one
  wire burst_drop = head_drop || quiesce;

  // Per-burst W bookkeeping
  wire wcmd_ready;
  wire [CMD_LEVEL_W-1:0] wcmd_level;
  wire wcmd_valid;
  wire wcmd_pop;
  wire [BURST_W:0] wcmd_beats;
  wire wcmd_drop;

  pud_fifo #(
      .WIDTH(WCMD_W),
      .DEPTH(CMD_DEPTH)
  ) u_wcmd_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(cmd_pop),
      .s_ready(wcmd_ready),
      .s_data ({head_beats, burst_drop}),
      .m_valid(wcmd_valid),
      .m_ready(wcmd_pop),
      .m_data ({wcmd_beats, wcmd_drop}),
      .level  (wcmd_level)
  );

  // The W stage picks its line queue by the head's copy flag, which is kept
  // in a shift register beside the queue, so the pick starts from a flop and
  // not from the queue's read mux, ahead of the line queues' late pop
  reg [CMD_DEPTH-1:0] wcopy_reg;
  wire wcmd_copy = wcopy_reg[0];

  // The line data pick has a flag of its own, so the pops of the two line
  // queues see a flag without the load of 258 data selects
  (* keep *) reg wcopy_data_reg;
  wire [CMD_DEPTH-1:0] wcopy_shifted = wcmd_pop ? (wcopy_reg >> 1) : wcopy_reg;
  wire [CMD_LEVEL_W-1:0] wcopy_slot = wcmd_level - {{(CMD_LEVEL_W - 1) {1'b0}}, wcmd_pop};
  wire [CMD_DEPTH-1:0] wcopy_bit = {{(CMD_DEPTH - 1) {1'b0}}, head_copy} << wcopy_slot;

  wire [CMD_DEPTH-1:0] wcopy_next = (cmd_pop && wcmd_ready) ? (wcopy_shifted | wcopy_bit) : wcopy_shifted;

  always @(posedge clk) begin
    if (!rst_n) begin
      wcopy_reg      <= {CMD_DEPTH{1'b0}};
      wcopy_data_reg <= 1'b0;
    end else begin
      wcopy_reg      <= wcopy_next;
      wcopy_data_reg <= wcopy_next[0];
    end
  end

  // Completions in burst order
  wire comp_ready;
  wire comp_valid;
  wire comp_pop;
  wire comp_needs_b;
  wire comp_block_last;
  wire comp_error;
  wire [COMP_LEVEL_W-1:0] comp_level_unused;

  pud_fifo #(
      .WIDTH(COMP_W),
      .DEPTH(COMP_DEPTH)
  ) u_comp_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(cmd_pop),
      .s_ready(comp_ready),
      .s_data ({!burst_drop, head_block_last, head_error}),
      .m_valid(comp_valid),
      .m_ready(comp_pop),
      .m_data ({comp_needs_b, comp_block_last, comp_error}),
      .level  (comp_level_unused)
  );

  // AW stage
  reg awvalid_reg;
  reg [ADDR_W-1:0] awaddr_reg;
  reg [BURST_W-1:0] awlen_reg;

  wire aw_free = !awvalid_reg || m_axi_awready;
  wire pinned = |(head_pins & pin_active);
  wire aw_load = cmd_valid && !burst_drop && !pinned && aw_free && wcmd_ready && comp_ready;
  wire drop_pass = cmd_valid && burst_drop && wcmd_ready && comp_ready;
  assign cmd_pop = aw_load || drop_pass;
  assign cmd_free = cmd_pop;

  assign m_axi_awvalid = rst_n && awvalid_reg;
  assign m_axi_awid = WRITE_ID;
  assign m_axi_awaddr = awaddr_reg;
  assign m_axi_awlen = {{(8 - BURST_W) {1'b0}}, awlen_reg};
  assign m_axi_awsize = BEAT_SIZE;
  assign m_axi_awburst = BURST_INCR;

  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid_reg <= 1'b0;
    end else begin
      if (m_axi_awready) awvalid_reg <= 1'b0;
      if (aw_load) awvalid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (aw_load) begin
      awaddr_reg <= head_addr;
      awlen_reg  <= head_beats[BURST_W-1:0] - 1'b1;
    end
  end

  // W stage; beats that leave under quiesce have every strobe off
  reg [BURST_W:0] beat_reg;
  wire out_ready;
  wire beat_last = ((beat_reg + 1'b1) == wcmd_beats);
  wire source_valid = wcmd_copy ? cq_valid : wq_valid;
  wire out_push = wcmd_valid && !wcmd_drop && source_valid && out_ready;
  wire line_drop = wcmd_valid && wcmd_drop && source_valid;
  wire line_done = out_push || line_drop;
  wire [1:0] source_strobe = wcmd_copy ? 2'b11 : wq_strobe;
  wire [LINE_W-1:0] source_data = wcopy_data_reg ? cq_data : wq_data;
  wire [LINE_W/16-1:0] strobe_lower = (source_strobe[0] && !quiesce) ? {(LINE_W / 16) {1'b1}} : {(LINE_W / 16) {1'b0}};
  wire [LINE_W/16-1:0] strobe_upper = (source_strobe[1] && !quiesce) ? {(LINE_W / 16) {1'b1}} : {(LINE_W / 16) {1'b0}};
  wire [LINE_W/8-1:0] strobe = {strobe_upper, strobe_lower};

  // Each queue's pop is formed on its own, without the shared line_done
  wire line_go = wcmd_valid && (wcmd_drop || out_ready);
  assign wq_pop   = line_go && !wcmd_copy && wq_valid;
  assign wl_free  = wq_pop;
  assign cq_pop   = line_go && wcmd_copy && cq_valid;
  assign cp_free  = cq_pop;
  assign wcmd_pop = line_done && beat_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg <= {(BURST_W + 1) {1'b0}};
    end else if (line_done) begin
      beat_reg <= beat_last ? {(BURST_W + 1) {1'b0}} : beat_reg + 1'b1;
    end
  end

  pud_skid #(
      .WIDTH(OUT_W)
  ) u_w_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(out_push),
      .s_ready(out_ready),
      .s_data ({beat_last, strobe, source_data}),
      .m_valid(m_axi_wvalid),
      .m_ready(m_axi_wready),
      .m_data ({m_axi_wlast, m_axi_wstrb, m_axi_wdata})
  );

  // B responses; a stray R beat in the same cycle goes first
  reg [COMP_LEVEL_W-1:0] b_open_reg;
  reg error_reg;

  wire b_match = (m_axi_bid == WRITE_ID) && (b_open_reg != {COMP_LEVEL_W{1'b0}});
  assign m_axi_bready = rst_n && !r_stray && (!b_match || (comp_valid && comp_needs_b));
  wire b_beat = m_axi_bvalid && m_axi_bready;
  wire b_take = b_beat && b_match;
  assign b_stray  = b_beat && !b_match;

  assign comp_pop = comp_valid && (!comp_needs_b || b_take);
  wire b_error = b_take && m_axi_bresp[1];
  wire block_error = error_reg || comp_error || b_error;

  assign retire = comp_pop && comp_block_last;
  assign retire_error = block_error;

  // A write counts once its AW is accepted. The B take comes through the
  // reset-gated bready, so it only picks a neighbour formed from the register.
  wire b_open_inc = m_axi_awvalid && m_axi_awready;
  (* keep *) wire [COMP_LEVEL_W-1:0] b_open_up = b_open_reg + 1'b1;
  (* keep *) wire [COMP_LEVEL_W-1:0] b_open_down = b_open_reg - 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_open_reg <= {COMP_LEVEL_W{1'b0}};
      error_reg  <= 1'b0;
    end else begin
      case ({
        b_open_inc, b_take
      })
        2'b10:   b_open_reg <= b_open_up;
        2'b01:   b_open_reg <= b_open_down;
        default: b_open_reg <= b_open_reg;
      endcase
      if (comp_pop) error_reg <= comp_block_last ? 1'b0 : block_error;
    end
  end

  assign busy = awvalid_reg || wcmd_valid || m_axi_wvalid || (b_open_reg != {COMP_LEVEL_W{1'b0}});
  assign pending = cmd_valid || wq_valid || cq_valid || comp_valid;

endmodule
