// Column-to-line packer of the soft buffer
//
// This is the channel buffer's writer run backwards. We walk the non-filler
// code bits in steps that each take the longest piece that fits the current
// line, reading two 32-lane banks and rotating them into place. When Zc is a
// multiple of 32 from 64 up, the second bank is the next column's first, so
// a line crosses a column in one step. The walk runs ahead of the data on
// credits from the output FIFO.
`include "pud_defs.vh"

module pud_ldpc_pack #(
    parameter ZC_W = 9,
    parameter BANKS = 12,
    parameter BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1
) (
    input wire clk,
    input wire rst_n,

    // Block parameters, held from start until done
    input  wire                   start,
    input  wire                   bg,
    input  wire [       ZC_W-1:0] zc,
    input  wire [           13:0] kp,
    input  wire [           13:0] f,
    input  wire [           14:0] nf_len,
    input  wire [`PUD_SHDR_W-1:0] hdr,
    output wire                   done,
    output wire                   idle,

    // Soft buffer banks, data a cycle after the address
    output reg  [  BANKS*7-1:0] rd_addr,
    input  wire [BANKS*256-1:0] rd_data,

    // Soft lines
    output wire                   m_soft_valid,
    input  wire                   m_soft_ready,
    output wire [`PUD_LINE_W-1:0] m_soft_data,
    output wire                   m_soft_last,
    output wire [`PUD_SHDR_W-1:0] m_soft_hdr
);

  localparam FIFO_DEPTH = 8;
  localparam FIFO_W = `PUD_LINE_W + 1 + `PUD_SHDR_W;
  localparam [ZC_W-1:0] LANES_PER_BANK = 32;

  integer lane;
  integer bank;

  // Walk state
  reg active_reg;
  reg [6:0] col_reg;
  reg [ZC_W-1:0] lane_reg;
  reg [ZC_W-1:0] col_left_reg;
  reg [5:0] fill_reg;
  reg [14:0] to_gap_reg;
  reg gap_pending_reg;
  reg [14:0] to_end_reg;
  reg [ZC_W-1:0] zc_reg;
  reg [6:0] kb_reg;
  reg seamless_reg;
  reg [BANK_W-1:0] last_bank_reg;
  reg [`PUD_SHDR_W-1:0] hdr_reg;

  // Output credits
  // fifo_s_ready is read by the soft checker only
  // verilator lint_off UNUSEDSIGNAL
  wire fifo_s_ready;
  // verilator lint_on UNUSEDSIGNAL
  wire [$clog2(FIFO_DEPTH+1)-1:0] fifo_level;
  reg s1_valid_reg;
  reg s1_emit_reg;
  reg s2_valid_reg;
  reg s2_emit_reg;
  reg out_valid_reg;
  wire [3:0] in_flight = {3'd0, s1_valid_reg && s1_emit_reg} + {3'd0, s2_valid_reg && s2_emit_reg} +
                         {3'd0, out_valid_reg};
  wire credit = ({{(4 - $clog2(FIFO_DEPTH + 1)) {1'b0}}, fifo_level} + in_flight) < FIFO_DEPTH;

  // Step of this cycle
  wire at_gap = gap_pending_reg && (to_gap_reg == 15'd0);
  wire [5:0] room = 6'd32 - fill_reg;

  wire [14:0] room_dist = {9'd0, room};
  wire [14:0] col_dist = {{(15 - ZC_W) {1'b0}}, col_left_reg};
  wire room_lt_end = (room_dist < to_end_reg);
  wire room_le_gap = !gap_pending_reg || (room_dist <= to_gap_reg);
  wire room_le_col = seamless_reg || (room_dist <= col_dist);
  wire end_le_gap = !gap_pending_reg || (to_end_reg <= to_gap_reg);
  wire end_le_col = seamless_reg || (to_end_reg <= col_dist);
  wire gap_le_col = seamless_reg || (to_gap_reg <= col_dist);

  // The end wins every tie, so that the last take is always take_end
  wire take_room = room_lt_end && room_le_gap && room_le_col;
  wire take_end = !take_room && end_le_gap && end_le_col;
  wire take_gap = !take_room && !take_end && gap_pending_reg && gap_le_col;
  wire take_col = !take_room && !take_end && !take_gap;

  // A take never passes 32 values
  wire [5:0] take = ({6{take_room}} & room) | ({6{take_end}} & to_end_reg[5:0]) |
                    ({6{take_gap}} & to_gap_reg[5:0]) | ({6{take_col}} & col_left_reg[5:0]);

  // Whether the take ends the column, compared for every choice beside the
  // others, so that no compare waits for the take
  wire room_ends_col = (room_dist >= col_dist);
  wire end_ends_col = (to_end_reg >= col_dist);
  wire gap_ends_col = (to_gap_reg >= col_dist);
  wire next_col = (take_room && room_ends_col) || (take_end && end_ends_col) ||
                  (take_gap && gap_ends_col) || take_col;

  wire step = active_reg && credit;
  wire do_jump = step && at_gap;
  wire do_take = step && !at_gap;

  // Position after the take
  wire [ZC_W-1:0] zc_plus_left = zc_reg + col_left_reg;
  wire [ZC_W-1:0] take_wide = {{(ZC_W - 6) {1'b0}}, take};
  wire [ZC_W-1:0] lane_sum = lane_reg + take_wide;
  wire [ZC_W-1:0] lane_wrapped = take_wide - col_left_reg;
  wire [ZC_W-1:0] left_after = col_left_reg - take_wide;
  wire [ZC_W-1:0] left_wrapped = zc_plus_left - take_wide;
  wire [6:0] fill_sum = {1'b0, fill_reg} + {1'b0, take};
  // A line is full exactly when the take is its room
  wire last = take_end;
  wire emit = take_room || take_end;

  wire [BANK_W-1:0] low_bank = lane_reg[ZC_W-1:5];
  wire [BANK_W-1:0] high_bank = (low_bank == last_bank_reg) ? {BANK_W{1'b0}} : low_bank + 1'b1;

  // Bank addresses: the banks below the current one hold the next column's
  // first lanes
  always @* begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      rd_addr[bank*7+:7] = (bank < low_bank) ? col_reg + 7'd1 : col_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
    end else if (start) begin
      active_reg <= 1'b1;
    end else if (do_take && last) begin
      active_reg <= 1'b0;
    end
    if (start) begin
      col_reg         <= 7'd2;
      lane_reg        <= {ZC_W{1'b0}};
      col_left_reg    <= zc;
      fill_reg        <= 6'd0;
      to_gap_reg      <= {1'b0, kp} - {5'd0, zc, 1'b0};
      gap_pending_reg <= (f != 14'd0);
      to_end_reg      <= nf_len;
      zc_reg          <= zc;
      kb_reg          <= (bg == `PUD_BG1) ? 7'd22 : 7'd10;
      seamless_reg    <= (zc[4:0] == 5'd0) && (zc > LANES_PER_BANK) && (BANKS > 1);
      last_bank_reg   <= last_bank(zc);
      hdr_reg         <= hdr;
    end else if (do_jump) begin
      col_reg         <= kb_reg;
      lane_reg        <= {ZC_W{1'b0}};
      col_left_reg    <= zc_reg;
      gap_pending_reg <= 1'b0;
    end else if (do_take) begin
      if (next_col) begin
        col_reg      <= col_reg + 7'd1;
        lane_reg     <= lane_wrapped;
        col_left_reg <= left_wrapped;
      end else begin
        lane_reg     <= lane_sum;
        col_left_reg <= left_after;
      end
      fill_reg   <= emit ? 6'd0 : fill_sum[5:0];
      to_end_reg <= to_end_reg - {9'd0, take};
      to_gap_reg <= to_gap_reg - {9'd0, take};
    end
  end

  // Last bank that holds lanes of a Zc-lane column
  function [BANK_W-1:0] last_bank;
    input [ZC_W-1:0] zc_value;
    // verilator lint_off UNUSEDSIGNAL
    reg [ZC_W-1:0] top_lane;
    // verilator lint_on UNUSEDSIGNAL
    begin
      top_lane  = zc_value - 1'b1;
      last_bank = top_lane[ZC_W-1:5];
    end
  endfunction

  // Stage 1: the banks are read
  reg [BANK_W-1:0] s1_low_reg;
  reg [BANK_W-1:0] s1_high_reg;
  reg [5:0] s1_shift_reg;
  reg [5:0] s1_fill_reg;
  reg [6:0] s1_end_reg;
  reg s1_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= do_take;
    end
    s1_emit_reg  <= emit;
    s1_low_reg   <= low_bank;
    s1_high_reg  <= high_bank;
    s1_shift_reg <= {1'b0, lane_reg[4:0]} - fill_reg;
    s1_fill_reg  <= fill_reg;
    s1_end_reg   <= fill_sum;
    s1_last_reg  <= last;
  end

  // Stage 2: two words picked, masks formed
  reg [511:0] s2_window_reg;
  reg [5:0] s2_shift_reg;
  reg [31:0] s2_keep_reg;
  reg [31:0] s2_new_reg;
  reg s2_last_reg;
  reg [255:0] low_word;
  reg [255:0] high_word;

  always @* begin
    low_word  = 256'd0;
    high_word = 256'd0;
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (s1_low_reg == bank[BANK_W-1:0]) low_word = rd_data[bank*256+:256];
      if (s1_high_reg == bank[BANK_W-1:0]) high_word = rd_data[bank*256+:256];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
    s2_emit_reg   <= s1_emit_reg;
    s2_window_reg <= {high_word, low_word};
    s2_shift_reg  <= s1_shift_reg;
    s2_last_reg   <= s1_last_reg;
    for (lane = 0; lane < 32; lane = lane + 1) begin
      s2_keep_reg[lane] <= (lane < s1_fill_reg);
      s2_new_reg[lane]  <= (lane < s1_end_reg);
    end
  end

  // Stage 3: rotate into place and merge with the line so far
  wire [1023:0] window_twice = {s2_window_reg, s2_window_reg};
  wire [511:0] rotated = window_twice[{1'b0, s2_shift_reg, 3'b000}+:512];
  reg [255:0] acc_reg;
  reg [255:0] line_next;
  reg [255:0] out_line_reg;
  reg out_last_reg;
  reg [`PUD_SHDR_W-1:0] out_hdr_reg;

  always @* begin
    for (lane = 0; lane < 32; lane = lane + 1) begin
      if (s2_keep_reg[lane]) line_next[lane*8+:8] = acc_reg[lane*8+:8];
      else if (s2_new_reg[lane]) line_next[lane*8+:8] = rotated[lane*8+:8];
      else line_next[lane*8+:8] = 8'd0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      acc_reg       <= 256'd0;
    end else begin
      out_valid_reg <= s2_valid_reg && s2_emit_reg;
      if (s2_valid_reg) acc_reg <= s2_emit_reg ? 256'd0 : line_next;
    end
    out_line_reg <= line_next;
    out_last_reg <= s2_last_reg;
    out_hdr_reg  <= hdr_reg;
  end

  // Output FIFO, with the header beside every line
  wire [FIFO_W-1:0] fifo_m_data;

  pud_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(FIFO_DEPTH)
  ) u_lines (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(out_valid_reg),
      .s_ready(fifo_s_ready),
      .s_data ({out_hdr_reg, out_last_reg, out_line_reg}),
      .m_valid(m_soft_valid),
      .m_ready(m_soft_ready),
      .m_data (fifo_m_data),
      .level  (fifo_level)
  );

  assign m_soft_data = fifo_m_data[`PUD_LINE_W-1:0];
  assign m_soft_last = fifo_m_data[`PUD_LINE_W];
  assign m_soft_hdr = fifo_m_data[`PUD_LINE_W+1+:`PUD_SHDR_W];

  assign done = do_take && last;
  assign idle = !active_reg && !s1_valid_reg && !s2_valid_reg && !out_valid_reg && !m_soft_valid;

endmodule
