// HARQ combine: old plus new with saturation, one line per cycle
//
// Lines of the block at the combine pointer are taken from the rate recovery
// as soon as the old line is in the reorder buffer (or at once for a new
// transmission). The sum goes to the engine stream and to the write issue,
// which also gets one command per 16-line burst. A line only starts when
// every queue behind the pipeline has room for it.
module pud_harq_cmb #(
    parameter ADDR_W = 40,
    parameter NLINES_W = 10,
    parameter ID_W = 5,
    parameter BURST_W = 4,
    parameter LINE_LLRS = 32,
    parameter LINE_BYTES_W = 5,
    parameter LD_DEPTH = 4,
    parameter WQ_DEPTH = 40,
    parameter CMD_DEPTH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire quiesce,

    // block at the combine pointer
    input  wire                cmb_valid,
    input  wire [  ADDR_W-1:0] cmb_addr,
    input  wire [NLINES_W-1:0] cmb_nlines,
    input  wire                cmb_combine,
    output wire                cmb_advance,

    // new values
    input  wire                   s_cbl_valid,
    output wire                   s_cbl_ready,
    input  wire [LINE_LLRS*8-1:0] s_cbl_data,
    input  wire                   s_cbl_touched,
    // The block length comes from the record; the checker compares last with it
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                   s_cbl_last,
    /* verilator lint_on UNUSEDSIGNAL */

    // reorder buffer
    output wire [       ID_W-1:0] line_id,
    output wire [    BURST_W-1:0] line_beat,
    input  wire                   line_ready,
    input  wire                   line_slot_busy,
    input  wire                   line_error,
    output wire                   line_read,
    input  wire [LINE_LLRS*8-1:0] line_data,
    output wire                   free,

    // combined lines to the engines
    output wire                   m_ld_valid,
    input  wire                   m_ld_ready,
    output wire [LINE_LLRS*8-1:0] m_ld_data,
    output wire                   m_ld_last,

    // write issue
    output wire                   wl_push,
    output wire [LINE_LLRS*8-1:0] wl_data,
    output wire                   wl_strobe,
    input  wire                   wl_free,
    output wire                   cmd_push,
    output wire [     ADDR_W-1:0] cmd_addr,
    output wire [      BURST_W:0] cmd_beats,
    output wire                   cmd_drop,
    output wire                   cmd_block_last,
    output wire                   cmd_error,
    input  wire                   cmd_free,

    output wire busy
);

  localparam LINE_W = LINE_LLRS * 8;
  localparam [BURST_W-1:0] BEAT_LAST = {BURST_W{1'b1}};
  localparam LD_LEVEL_W = $clog2(LD_DEPTH + 1);
  localparam WQ_LEVEL_W = $clog2(WQ_DEPTH + 1);
  localparam CMD_LEVEL_W = $clog2(CMD_DEPTH + 1);
  localparam [LD_LEVEL_W-1:0] LD_FULL = LD_DEPTH;
  localparam [WQ_LEVEL_W-1:0] WQ_FULL = WQ_DEPTH;
  localparam [CMD_LEVEL_W-1:0] CMD_FULL = CMD_DEPTH;
  localparam signed [8:0] VALUE_MAX = 9'sd127;
  localparam signed [8:0] VALUE_MIN = -9'sd127;
  localparam [7:0] BLOCK_END = 8'h80;

  reg [NLINES_W-1:0] line_reg;
  reg [ID_W-1:0] id_reg;

  reg c1_valid_reg;
  reg [LINE_W-1:0] c1_new_reg;
  reg [LINE_LLRS-1:0] c1_end_reg;
  reg c1_strobe_reg;
  reg c1_combine_reg;
  reg c1_block_last_reg;
  reg c1_burst_end_reg;
  reg c1_error_reg;
  reg [ADDR_W-1:0] c1_addr_reg;
  reg [BURST_W:0] c1_beats_reg;

  reg c2_valid_reg;
  reg [LINE_W-1:0] c2_data_reg;
  reg c2_strobe_reg;
  reg c2_block_last_reg;
  reg c2_burst_end_reg;
  reg c2_error_reg;
  reg [ADDR_W-1:0] c2_addr_reg;
  reg [BURST_W:0] c2_beats_reg;
  reg burst_any_reg;

  wire [LD_LEVEL_W-1:0] ld_level_unused;
  reg [LD_LEVEL_W-1:0] ld_credit_reg;
  reg [WQ_LEVEL_W-1:0] wl_credit_reg;
  reg [CMD_LEVEL_W-1:0] cmd_credit_reg;

  // Position in the block
  wire [BURST_W-1:0] beat = line_reg[BURST_W-1:0];
  wire block_last = (line_reg == cmb_nlines - 1'b1);
  wire burst_end = (beat == BEAT_LAST) || block_last;

  // Room behind the pipeline, as credits taken when a line starts
  wire ld_room = (ld_credit_reg != {LD_LEVEL_W{1'b0}});
  wire wl_room = (wl_credit_reg != {WQ_LEVEL_W{1'b0}});
  wire cmd_room = (cmd_credit_reg != {CMD_LEVEL_W{1'b0}});

  // A quiesce stops the prefetch, so a burst whose AR was never raised has no
  // slot and is combined with old = 0. Issued bursts are exactly the busy
  // slots from id_reg on, because slots are allocated and used in rotation.
  wire burst_read = cmb_combine && (line_slot_busy || !quiesce);
  wire old_ready = !burst_read || line_ready;
  wire fire = rst_n && s_cbl_valid && cmb_valid && old_ready && ld_room && wl_room && cmd_room;

  assign s_cbl_ready = fire;
  assign cmb_advance = fire && block_last;
  assign line_id = id_reg;
  assign line_beat = beat;
  assign line_read = fire && burst_read;
  assign free = fire && burst_read && burst_end;
  assign busy = c1_valid_reg || c2_valid_reg || (line_reg != {NLINES_W{1'b0}});

  wire ld_free = m_ld_valid && m_ld_ready;
  wire cmd_take = fire && burst_end;

  always @(posedge clk) begin
    if (!rst_n) begin
      ld_credit_reg  <= LD_FULL;
      wl_credit_reg  <= WQ_FULL;
      cmd_credit_reg <= CMD_FULL;
    end else begin
      if (fire && !ld_free) ld_credit_reg <= ld_credit_reg - 1'b1;
      else if (ld_free && !fire) ld_credit_reg <= ld_credit_reg + 1'b1;
      if (fire && !wl_free) wl_credit_reg <= wl_credit_reg - 1'b1;
      else if (wl_free && !fire) wl_credit_reg <= wl_credit_reg + 1'b1;
      if (cmd_take && !cmd_free) cmd_credit_reg <= cmd_credit_reg - 1'b1;
      else if (cmd_free && !cmd_take) cmd_credit_reg <= cmd_credit_reg + 1'b1;
    end
  end

  // Position counters
  always @(posedge clk) begin
    if (!rst_n) begin
      line_reg <= {NLINES_W{1'b0}};
      id_reg   <= {ID_W{1'b0}};
    end else if (fire) begin
      line_reg <= block_last ? {NLINES_W{1'b0}} : line_reg + 1'b1;
      if (free) id_reg <= id_reg + 1'b1;
    end
  end

  // Stage 1: the old line comes out of the reorder buffer
  wire [ADDR_W-1:0] burst_offset = {
    {(ADDR_W - NLINES_W - LINE_BYTES_W) {1'b0}},
    line_reg[NLINES_W-1:BURST_W],
    {(BURST_W + LINE_BYTES_W) {1'b0}}
  };

  always @(posedge clk) begin
    if (!rst_n) c1_valid_reg <= 1'b0;
    else c1_valid_reg <= fire;
  end

  // Values past the block end arrive as -128 and are written as 0, whatever
  // the old line holds, because a region may last have held a longer block.
  reg [LINE_LLRS-1:0] block_end;
  integer end_lane;
  always @(*) begin
    for (end_lane = 0; end_lane < LINE_LLRS; end_lane = end_lane + 1) begin
      block_end[end_lane] = (s_cbl_data[end_lane*8+:8] == BLOCK_END);
    end
  end

  // The stage 1 fields load whenever a line is offered, because an enable of
  // fire would hang some 300 loads on the reorder buffer lookup. They are
  // only used when c1_valid_reg is set, and then fire loaded them.
  always @(posedge clk) begin
    if (s_cbl_valid) begin
      c1_new_reg        <= s_cbl_data;
      c1_end_reg        <= block_end;
      c1_strobe_reg     <= s_cbl_touched || !cmb_combine;
      c1_combine_reg    <= burst_read;
      c1_block_last_reg <= block_last;
      c1_burst_end_reg  <= burst_end;
      c1_error_reg      <= burst_read && line_error;
      c1_addr_reg       <= cmb_addr + burst_offset;
      c1_beats_reg      <= {1'b0, beat} + 1'b1;
    end
  end

  // Saturating add per value
  reg [LINE_W-1:0] sum;
  reg signed [8:0] total;
  integer lane;
  always @(*) begin
    for (lane = 0; lane < LINE_LLRS; lane = lane + 1) begin
      total = $signed({c1_new_reg[lane*8+7], c1_new_reg[lane*8+:8]});
      if (c1_combine_reg) begin
        total = total + $signed({line_data[lane*8+7], line_data[lane*8+:8]});
      end
      if (total > VALUE_MAX) total = VALUE_MAX;
      else if (total < VALUE_MIN) total = VALUE_MIN;
      sum[lane*8+:8] = c1_end_reg[lane] ? 8'd0 : total[7:0];
    end
  end

  // Stage 2: one combined line for the engines and the write issue
  always @(posedge clk) begin
    if (!rst_n) begin
      c2_valid_reg  <= 1'b0;
      burst_any_reg <= 1'b0;
    end else begin
      c2_valid_reg <= c1_valid_reg;
      if (c2_valid_reg) burst_any_reg <= c2_burst_end_reg ? 1'b0 : (burst_any_reg || c2_strobe_reg);
    end
  end

  always @(posedge clk) begin
    if (c1_valid_reg) begin
      c2_data_reg       <= sum;
      c2_strobe_reg     <= c1_strobe_reg;
      c2_block_last_reg <= c1_block_last_reg;
      c2_burst_end_reg  <= c1_burst_end_reg;
      c2_error_reg      <= c1_error_reg;
      c2_addr_reg       <= c1_addr_reg;
      c2_beats_reg      <= c1_beats_reg;
    end
  end

  assign wl_push = c2_valid_reg;
  assign wl_data = c2_data_reg;
  assign wl_strobe = c2_strobe_reg;
  assign cmd_push = c2_valid_reg && c2_burst_end_reg;
  assign cmd_addr = c2_addr_reg;
  assign cmd_beats = c2_beats_reg;
  assign cmd_drop = !(burst_any_reg || c2_strobe_reg);
  assign cmd_block_last = c2_block_last_reg;
  assign cmd_error = c2_error_reg;

  // Engine stream
  wire ld_ready_unused;

  pud_fifo #(
      .WIDTH(LINE_W + 1),
      .DEPTH(LD_DEPTH)
  ) u_ld_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(c2_valid_reg),
      .s_ready(ld_ready_unused),
      .s_data ({c2_block_last_reg, c2_data_reg}),
      .m_valid(m_ld_valid),
      .m_ready(m_ld_ready),
      .m_data ({m_ld_last, m_ld_data}),
      .level  (ld_level_unused)
  );

endmodule
