// UL-SCH code-block buffers: saturating accumulation and line readout
//
// Each of the two buffers is an even-line and an odd-line RAM with a valid
// bit per line. A run is a read-modify-write of at most one line per bank
// over four stages, with writes of the two previous cycles forwarded into
// the capture stage. The forwarding matches and the valid-bit lookup are
// made at the operation stage and registered, so the capture stage only
// selects. A finished buffer is read out one line per cycle.
`include "pud_defs.vh"

// The FIFO status outputs that we do not need are left open.
// verilator lint_off PINCONNECTEMPTY

module pud_ulsch_rr_cbuf (
    input wire clk,
    input wire rst_n,

    // Update operations
    input wire                     op_valid,
    input wire                     op_buffer,
    input wire [   `PUD_NCB_W-1:0] op_start,
    input wire [              4:0] op_count,
    input wire [              4:0] op_lane,
    input wire [16*`PUD_LLR_W-1:0] op_values,
    input wire                     op_block_end,
    input wire [`PUD_NLINES_W-1:0] op_nlines,
    input wire [              4:0] op_tail,

    // Lines to the HARQ manager
    output wire                   m_cbl_valid,
    input  wire                   m_cbl_ready,
    output wire [`PUD_LINE_W-1:0] m_cbl_data,
    output wire                   m_cbl_touched,
    output wire                   m_cbl_last,

    output reg  free_valid_reg,
    output reg  free_buffer_reg,
    output wire busy
);

  localparam LANES = `PUD_LINE_LLRS;
  localparam LINE_W = `PUD_LINE_W;
  localparam LLR_W = `PUD_LLR_W;
  localparam NLINES_W = `PUD_NLINES_W;
  localparam BANK_LINES = 396;
  localparam BANK_ADDR_W = 9;
  localparam MEMBER_W = 5;
  localparam MEMBERS = 2 ** MEMBER_W;
  localparam GROUPS = (BANK_LINES + MEMBERS - 1) / MEMBERS;
  localparam OUT_DEPTH = 4;
  localparam OUT_W = LINE_W + 2;
  localparam TAIL_W = 5;
  localparam REQ_W = 1 + NLINES_W + TAIL_W;
  localparam [LLR_W-1:0] BLOCK_END = 8'h80;

  function [LLR_W-1:0] sat_add;
    input [LLR_W-1:0] a;
    input [LLR_W-1:0] b;
    reg [LLR_W:0] sum;
    begin
      sum = {a[LLR_W-1], a} + {b[LLR_W-1], b};
      if (!sum[LLR_W] && sum[LLR_W-1]) sat_add = 8'sd127;
      else if (sum[LLR_W] && (!sum[LLR_W-1] || sum[LLR_W-1:0] == 8'h80)) sat_add = 8'h81;
      else sat_add = sum[LLR_W-1:0];
    end
  endfunction

  // Lines and lanes of the operation
  wire [NLINES_W-1:0] line_first = op_start[`PUD_NCB_W-1:5];
  wire [NLINES_W-1:0] line_second = line_first + 1'b1;
  wire [4:0] lane_first = op_start[4:0];
  wire [LANES-1:0] mask_first;
  wire [LANES-1:0] mask_second;
  wire [LINE_W-1:0] rotated;
  wire [LANES-1:0] upper_lanes = {LANES{1'b1}} << lane_first;
  integer lane;

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      localparam [4:0] LANE = g;
      wire [4:0] relative = LANE - lane_first;
      wire [4:0] source = LANE - op_lane;
      assign mask_first[g]  = (relative < op_count) && upper_lanes[g];
      assign mask_second[g] = (relative < op_count) && !upper_lanes[g];
      wire [LLR_W-1:0] value = op_values[source[3:0]*LLR_W+:LLR_W];

      // An input of -128 is taken as -127 here, ahead of the accumulation loop
      assign rotated[g*LLR_W+:LLR_W] = source[4] ? {LLR_W{1'b0}} : (value == 8'h80) ? 8'h81 : value;
    end
  endgenerate

  wire                   odd_first = line_first[0];
  wire [   NLINES_W-1:0] line_even = odd_first ? line_second : line_first;
  wire [   NLINES_W-1:0] line_odd = odd_first ? line_first : line_second;
  wire [      LANES-1:0] mask_even = odd_first ? mask_second : mask_first;
  wire [      LANES-1:0] mask_odd = odd_first ? mask_first : mask_second;

  // Capture stage
  reg                    d2_valid_reg;
  reg                    d2_buffer_reg;
  reg  [   NLINES_W-1:0] d2_line_even_reg;
  reg  [   NLINES_W-1:0] d2_line_odd_reg;
  reg  [      LANES-1:0] d2_mask_even_reg;
  reg  [      LANES-1:0] d2_mask_odd_reg;
  reg  [     LINE_W-1:0] d2_rotated_reg;
  reg                    d2_hit_even_now_reg;
  reg                    d2_hit_even_last_reg;
  reg                    d2_hit_odd_now_reg;
  reg                    d2_hit_odd_last_reg;
  reg                    d2_stored_even_reg;
  reg                    d2_stored_odd_reg;
  reg                    d2_block_end_reg;
  reg  [   NLINES_W-1:0] d2_nlines_reg;
  reg  [     TAIL_W-1:0] d2_tail_reg;

  // Add and write stage
  reg                    d3_valid_reg;
  reg                    d3_buffer_reg;
  reg  [   NLINES_W-1:0] d3_line_even_reg;
  reg  [   NLINES_W-1:0] d3_line_odd_reg;
  reg  [     GROUPS-1:0] d3_group_even_reg;
  reg  [     GROUPS-1:0] d3_group_odd_reg;
  reg  [    MEMBERS-1:0] d3_member_even_reg;
  reg  [    MEMBERS-1:0] d3_member_odd_reg;
  reg  [      LANES-1:0] d3_mask_even_reg;
  reg  [      LANES-1:0] d3_mask_odd_reg;
  reg  [     LINE_W-1:0] d3_rotated_reg;
  reg  [     LINE_W-1:0] d3_base_even_reg;
  reg  [     LINE_W-1:0] d3_base_odd_reg;
  reg                    d3_block_end_reg;
  reg  [   NLINES_W-1:0] d3_nlines_reg;
  reg  [     TAIL_W-1:0] d3_tail_reg;

  // Previous cycle's writes
  reg  [     LINE_W-1:0] last_even_data_reg;
  reg  [     LINE_W-1:0] last_odd_data_reg;

  reg  [ BANK_LINES-1:0] line_valid_reg                                   [0:3];

  // RAM ports, index {buffer, bank}
  reg                    ram_wr_en                                        [0:3];
  reg  [BANK_ADDR_W-1:0] ram_wr_addr                                      [0:3];
  reg  [     LINE_W-1:0] ram_wr_data                                      [0:3];
  reg                    ram_rd_en                                        [0:3];
  reg  [BANK_ADDR_W-1:0] ram_rd_addr                                      [0:3];
  wire [     LINE_W-1:0] ram_rd_data                                      [0:3];

  // Sums
  reg  [     LINE_W-1:0] write_even;
  reg  [     LINE_W-1:0] write_odd;
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      write_even[lane*LLR_W+:LLR_W] = d3_mask_even_reg[lane] ?
          sat_add(d3_base_even_reg[lane*LLR_W+:LLR_W], d3_rotated_reg[lane*LLR_W+:LLR_W]) :
          d3_base_even_reg[lane*LLR_W+:LLR_W];
      write_odd[lane*LLR_W+:LLR_W] = d3_mask_odd_reg[lane] ?
          sat_add(d3_base_odd_reg[lane*LLR_W+:LLR_W], d3_rotated_reg[lane*LLR_W+:LLR_W]) :
          d3_base_odd_reg[lane*LLR_W+:LLR_W];
    end
  end

  wire write_even_en = d3_valid_reg && (|d3_mask_even_reg);
  wire write_odd_en = d3_valid_reg && (|d3_mask_odd_reg);

  // Valid bits to set. The write lines are predecoded into a group and a
  // member one-hot a stage early, so the line registers do not drive a
  // 396-way decoder besides the forwarding compares.
  wire [BANK_LINES-1:0] set_even;
  wire [BANK_LINES-1:0] set_odd;
  generate
    for (g = 0; g < BANK_LINES; g = g + 1) begin : g_set
      assign set_even[g] = d3_group_even_reg[g/MEMBERS] && d3_member_even_reg[g%MEMBERS];
      assign set_odd[g]  = d3_group_odd_reg[g/MEMBERS] && d3_member_odd_reg[g%MEMBERS];
    end
  endgenerate

  // Forwarding matches, one stage ahead
  wire hit_even_now = d2_valid_reg && (|d2_mask_even_reg) && (d2_buffer_reg == op_buffer) &&
      (d2_line_even_reg == line_even);
  wire hit_even_last = write_even_en && (d3_buffer_reg == op_buffer) &&
      (d3_line_even_reg == line_even);
  wire hit_odd_now = d2_valid_reg && (|d2_mask_odd_reg) && (d2_buffer_reg == op_buffer) &&
      (d2_line_odd_reg == line_odd);
  wire hit_odd_last = write_odd_en && (d3_buffer_reg == op_buffer) && (d3_line_odd_reg == line_odd);

  // Valid bits padded to the index range, the pad reads as untouched
  wire [2**BANK_ADDR_W-1:0] valid_even = {
    {(2 ** BANK_ADDR_W - BANK_LINES) {1'b0}}, line_valid_reg[{op_buffer, 1'b0}]
  };
  wire [2**BANK_ADDR_W-1:0] valid_odd = {
    {(2 ** BANK_ADDR_W - BANK_LINES) {1'b0}}, line_valid_reg[{op_buffer, 1'b1}]
  };

  // A valid bit set by the write in this cycle is missed here, but that
  // write is the one forwarded as last, which takes precedence.
  wire stored_even = valid_even[line_even[NLINES_W-1:1]];
  wire stored_odd = valid_odd[line_odd[NLINES_W-1:1]];

  // Forwarding into the capture stage
  wire forward_even_now = d2_hit_even_now_reg;
  wire forward_even_last = d2_hit_even_last_reg;
  wire forward_odd_now = d2_hit_odd_now_reg;
  wire forward_odd_last = d2_hit_odd_last_reg;
  wire [LINE_W-1:0] base_even = forward_even_now ? write_even :
      forward_even_last ? last_even_data_reg :
      d2_stored_even_reg ? ram_rd_data[{d2_buffer_reg, 1'b0}] : {LINE_W{1'b0}};
  wire [LINE_W-1:0] base_odd = forward_odd_now ? write_odd :
      forward_odd_last ? last_odd_data_reg :
      d2_stored_odd_reg ? ram_rd_data[{d2_buffer_reg, 1'b1}] : {LINE_W{1'b0}};

  // Readout
  wire request_valid;
  wire request_ready;
  wire [REQ_W-1:0] request_data;
  reg read_active_reg;
  reg read_buffer_reg;
  reg [NLINES_W-1:0] read_line_reg;
  reg [NLINES_W-1:0] read_nlines_reg;
  reg [TAIL_W-1:0] read_tail_reg;
  reg [LANES-1:0] read_end_reg;
  reg read_pending_reg;
  reg read_bank_reg;
  reg read_touched_reg;
  reg read_last_reg;
  wire [2:0] out_level;
  wire out_valid;
  wire [OUT_W-1:0] out_data;

  wire read_issue = read_active_reg && ({1'b0, out_level} + {3'd0, read_pending_reg} < OUT_DEPTH);
  wire read_final = read_line_reg == read_nlines_reg - 1'b1;
  wire [2**BANK_ADDR_W-1:0] valid_read = {
    {(2 ** BANK_ADDR_W - BANK_LINES) {1'b0}}, line_valid_reg[{read_buffer_reg, read_line_reg[0]}]
  };
  wire read_touched = valid_read[read_line_reg[NLINES_W-1:1]];
  wire [LINE_W-1:0] read_data = ram_rd_data[{read_buffer_reg, read_bank_reg}];

  // Lanes past NF_LEN in the last line carry -128, so that the HARQ manager
  // writes them as 0 over whatever a longer block left there
  wire [LANES-1:0] end_lanes = (read_final && (read_tail_reg != {TAIL_W{1'b0}})) ?
      ({LANES{1'b1}} << read_tail_reg) : {LANES{1'b0}};
  reg [LINE_W-1:0] read_line;
  integer out_lane;
  always @(*) begin
    for (out_lane = 0; out_lane < LANES; out_lane = out_lane + 1) begin
      read_line[out_lane*LLR_W+:LLR_W] = read_end_reg[out_lane] ? BLOCK_END :
          read_touched_reg ? read_data[out_lane*LLR_W+:LLR_W] : {LLR_W{1'b0}};
    end
  end

  assign request_ready = rst_n && !read_active_reg;

  pud_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(2)
  ) u_request_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(d3_valid_reg && d3_block_end_reg),
      .s_ready(),
      .s_data ({d3_buffer_reg, d3_tail_reg, d3_nlines_reg}),
      .m_valid(request_valid),
      .m_ready(request_ready),
      .m_data (request_data),
      .level  ()
  );

  // RAM port selection
  integer ram;
  always @(*) begin
    for (ram = 0; ram < 4; ram = ram + 1) begin
      ram_wr_en[ram]   = (ram[1] == d3_buffer_reg) && (ram[0] ? write_odd_en : write_even_en);
      ram_wr_addr[ram] = ram[0] ? d3_line_odd_reg[NLINES_W-1:1] : d3_line_even_reg[NLINES_W-1:1];
      ram_wr_data[ram] = ram[0] ? write_odd : write_even;
      if (op_valid && (ram[1] == op_buffer)) begin
        ram_rd_en[ram]   = ram[0] ? (|mask_odd) : (|mask_even);
        ram_rd_addr[ram] = ram[0] ? line_odd[NLINES_W-1:1] : line_even[NLINES_W-1:1];
      end else begin
        ram_rd_en[ram] = read_issue && (ram[1] == read_buffer_reg) && (ram[0] == read_line_reg[0]);
        ram_rd_addr[ram] = read_line_reg[NLINES_W-1:1];
      end
    end
  end

  generate
    for (g = 0; g < 4; g = g + 1) begin : g_bank
      pud_ram_1r1w #(
          .DEPTH(BANK_LINES),
          .WIDTH(LINE_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (ram_wr_en[g]),
          .wr_addr(ram_wr_addr[g]),
          .wr_data(ram_wr_data[g]),
          .rd_en  (ram_rd_en[g]),
          .rd_addr(ram_rd_addr[g]),
          .rd_data(ram_rd_data[g])
      );
    end
  endgenerate

  // Pipeline control
  integer bank;
  always @(posedge clk) begin
    if (!rst_n) begin
      d2_valid_reg <= 1'b0;
      d2_hit_even_now_reg <= 1'b0;
      d2_hit_even_last_reg <= 1'b0;
      d2_hit_odd_now_reg <= 1'b0;
      d2_hit_odd_last_reg <= 1'b0;
      d2_stored_even_reg <= 1'b0;
      d2_stored_odd_reg <= 1'b0;
      d3_valid_reg <= 1'b0;
      d3_block_end_reg <= 1'b0;
      for (bank = 0; bank < 4; bank = bank + 1) line_valid_reg[bank] <= {BANK_LINES{1'b0}};
      read_active_reg <= 1'b0;
      read_buffer_reg <= 1'b0;
      read_line_reg <= {NLINES_W{1'b0}};
      read_nlines_reg <= {NLINES_W{1'b0}};
      read_tail_reg <= {TAIL_W{1'b0}};
      read_end_reg <= {LANES{1'b0}};
      read_pending_reg <= 1'b0;
      read_bank_reg <= 1'b0;
      read_touched_reg <= 1'b0;
      read_last_reg <= 1'b0;
      free_valid_reg <= 1'b0;
      free_buffer_reg <= 1'b0;
    end else begin
      d2_valid_reg <= op_valid;
      d2_hit_even_now_reg <= hit_even_now;
      d2_hit_even_last_reg <= hit_even_last;
      d2_hit_odd_now_reg <= hit_odd_now;
      d2_hit_odd_last_reg <= hit_odd_last;
      d2_stored_even_reg <= stored_even;
      d2_stored_odd_reg <= stored_odd;
      d3_valid_reg <= d2_valid_reg;
      d3_block_end_reg <= d2_valid_reg && d2_block_end_reg;

      // Valid bits set on write and cleared on readout
      if (write_even_en)
        line_valid_reg[{d3_buffer_reg, 1'b0}] <= line_valid_reg[{d3_buffer_reg, 1'b0}] | set_even;
      if (write_odd_en)
        line_valid_reg[{d3_buffer_reg, 1'b1}] <= line_valid_reg[{d3_buffer_reg, 1'b1}] | set_odd;
      if (read_issue) begin
        line_valid_reg[{read_buffer_reg, read_line_reg[0]}][read_line_reg[NLINES_W-1:1]] <= 1'b0;
      end

      // Readout sequencing
      free_valid_reg <= 1'b0;
      if (!read_active_reg && request_valid) begin
        read_active_reg <= 1'b1;
        read_buffer_reg <= request_data[REQ_W-1];
        read_nlines_reg <= request_data[NLINES_W-1:0];
        read_tail_reg   <= request_data[NLINES_W+:TAIL_W];
        read_line_reg   <= {NLINES_W{1'b0}};
      end
      read_pending_reg <= read_issue;
      if (read_issue) begin
        read_bank_reg <= read_line_reg[0];
        read_touched_reg <= read_touched;
        read_last_reg <= read_final;
        read_end_reg <= end_lanes;
        read_line_reg <= read_line_reg + 1'b1;
        if (read_final) begin
          read_active_reg <= 1'b0;
          free_valid_reg  <= 1'b1;
          free_buffer_reg <= read_buffer_reg;
        end
      end
    end
  end

  // Data path registers
  always @(posedge clk) begin
    d2_buffer_reg <= op_buffer;
    d2_line_even_reg <= line_even;
    d2_line_odd_reg <= line_odd;
    d2_mask_even_reg <= mask_even;
    d2_mask_odd_reg <= mask_odd;
    d2_rotated_reg <= rotated;
    d2_block_end_reg <= op_block_end;
    d2_nlines_reg <= op_nlines;
    d2_tail_reg <= op_tail;
    d3_buffer_reg <= d2_buffer_reg;
    d3_line_even_reg <= d2_line_even_reg;
    d3_line_odd_reg <= d2_line_odd_reg;
    d3_group_even_reg <= {{(GROUPS - 1) {1'b0}}, 1'b1} << d2_line_even_reg[NLINES_W-1:MEMBER_W+1];
    d3_group_odd_reg <= {{(GROUPS - 1) {1'b0}}, 1'b1} << d2_line_odd_reg[NLINES_W-1:MEMBER_W+1];
    d3_member_even_reg <= {{(MEMBERS - 1) {1'b0}}, 1'b1} << d2_line_even_reg[MEMBER_W:1];
    d3_member_odd_reg <= {{(MEMBERS - 1) {1'b0}}, 1'b1} << d2_line_odd_reg[MEMBER_W:1];
    d3_mask_even_reg <= d2_mask_even_reg;
    d3_mask_odd_reg <= d2_mask_odd_reg;
    d3_rotated_reg <= d2_rotated_reg;
    d3_base_even_reg <= base_even;
    d3_base_odd_reg <= base_odd;
    d3_nlines_reg <= d2_nlines_reg;
    d3_tail_reg <= d2_tail_reg;
    last_even_data_reg <= write_even;
    last_odd_data_reg <= write_odd;
  end

  // Output queue
  pud_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(read_pending_reg),
      .s_ready(),
      .s_data ({read_last_reg, read_touched_reg, read_line}),
      .m_valid(out_valid),
      .m_ready(m_cbl_ready),
      .m_data (out_data),
      .level  (out_level)
  );

  assign m_cbl_valid = out_valid;
  assign m_cbl_data = out_data[LINE_W-1:0];
  assign m_cbl_touched = out_data[LINE_W];
  assign m_cbl_last = out_data[LINE_W+1];
  assign busy = d2_valid_reg || d3_valid_reg || read_active_reg || read_pending_reg ||
      request_valid || out_valid;

endmodule

// verilator lint_on PINCONNECTEMPTY
