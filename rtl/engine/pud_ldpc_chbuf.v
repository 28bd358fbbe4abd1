// Channel buffer of one code block and its writer
//
// Lines of the non-filler circular buffer are placed into Zc-lane columns in
// code-bit order, starting at column 2. At the filler gap the writer skips F
// lanes and leaves them 0, and the tail past NF_LEN stays 0 as well. A column
// is written when it is complete, and the last one when the block ends.
module pud_ldpc_chbuf #(
    parameter Z_LANES = 384,
    parameter ZC_W = 9
) (
    input wire clk,
    input wire rst_n,

    // Block parameters, valid with start
    input  wire            start,
    input  wire [ZC_W-1:0] zc,
    input  wire [    13:0] kp,
    input  wire [    13:0] f,
    input  wire [    14:0] nf_len,
    output wire            busy,
    output wire            done,

    // Lines
    input  wire         s_ld_valid,
    output wire         s_ld_ready,
    input  wire [255:0] s_ld_data,
    input  wire         s_ld_last,

    // Filled buffer
    output wire                 full,
    output wire [          6:0] columns,
    input  wire                 release_buffer,
    input  wire                 rd_en,
    input  wire [          6:0] rd_addr,
    output wire [Z_LANES*8-1:0] rd_data
);

  localparam VEC_W = Z_LANES * 8;
  localparam S_IDLE = 2'd0;
  localparam S_FILL = 2'd1;
  localparam S_FULL = 2'd2;

  reg [1:0] state_reg;
  reg [6:0] col_reg;
  reg [ZC_W-1:0] lane_reg;
  reg [ZC_W-1:0] room_reg;
  reg [14:0] to_end_reg;
  reg [14:0] to_gap_reg;
  reg [13:0] gap_left_reg;
  reg [ZC_W-1:0] zc_reg;
  reg [255:0] line_reg;
  reg line_valid_reg;
  reg line_last_reg;
  reg [5:0] index_reg;
  reg [VEC_W-1:0] acc_reg;
  reg [6:0] columns_reg;

  // Step of this cycle
  // The distances to the column end, the block end and the gap are kept as
  // registers next to lane_reg, so the step does not start with
  // a subtract.
  wire at_end = (to_end_reg == 15'd0);
  wire at_gap = (gap_left_reg != 0) && (to_gap_reg == 15'd0);
  wire [ZC_W-1:0] room = room_reg;
  wire [5:0] line_left = 6'd32 - index_reg;
  wire [14:0] to_end = to_end_reg;
  wire [14:0] to_gap = to_gap_reg;

  reg [14:0] take;
  reg [13:0] skip;
  always @* begin
    take = {9'd0, line_left};
    if ({{(15 - ZC_W) {1'b0}}, room} < take) take = {{(15 - ZC_W) {1'b0}}, room};
    if (to_end < take) take = to_end;
    if (gap_left_reg != 0 && to_gap < take) take = to_gap;
    skip = (gap_left_reg < {{(14 - ZC_W) {1'b0}}, room}) ? gap_left_reg : {{(14 - ZC_W) {1'b0}}, room};
  end

  wire work = (state_reg == S_FILL) && line_valid_reg;
  wire do_skip = work && !at_end && at_gap;
  wire do_take = work && !at_end && !at_gap;
  wire [ZC_W-1:0] step = do_skip ? skip[ZC_W-1:0] : (do_take ? take[ZC_W-1:0] : {ZC_W{1'b0}});
  wire [ZC_W:0] lane_next = lane_reg + step;
  wire col_full = (step == room);
  wire line_used = work && (at_end || (do_take && ((take == {9'd0, line_left}) ||
                                                  (take == to_end))));
  wire block_end = line_used && line_last_reg;

  // Incoming lines
  wire fifo_s_ready;
  wire fifo_m_valid;
  wire [256:0] fifo_m_data;
  wire line_pop = fifo_m_valid && (state_reg == S_FILL) &&
                  (!line_valid_reg || (line_used && !line_last_reg));

  assign s_ld_ready = (state_reg == S_FILL) && fifo_s_ready;

  pud_fifo #(
      .WIDTH(257),
      .DEPTH(2)
  ) u_lines (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_ld_valid && s_ld_ready),
      .s_ready(fifo_s_ready),
      .s_data ({s_ld_last, s_ld_data}),
      .m_valid(fifo_m_valid),
      .m_ready(line_pop),
      .m_data (fifo_m_data),
      // verilator lint_off PINCONNECTEMPTY
      .level  ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Placement, one cycle behind the step
  wire flush = block_end && !col_full && (lane_next != 0);
  reg  place_valid_reg;
  reg  write_reg;

  // Column clear, one copy per group of lanes
  // The clear reaches every accumulator flop, so it is built as several
  // registers rather than one net from write_reg. They are kept, because
  // synthesis would otherwise join the equal copies into one.
  localparam CLEAR_COPIES = 8;
  (* keep *) reg [CLEAR_COPIES-1:0] acc_clear_reg;
  reg [6:0] write_col_reg;
  reg [5:0] place_index_reg;
  reg [ZC_W-1:0] place_lane_reg;
  reg [ZC_W:0] place_end_reg;
  reg [255:0] place_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      place_valid_reg <= 1'b0;
      write_reg       <= 1'b0;
      acc_clear_reg   <= {CLEAR_COPIES{1'b0}};
    end else begin
      place_valid_reg <= do_take;
      write_reg       <= (work && col_full) || flush;
      acc_clear_reg   <= {CLEAR_COPIES{(work && col_full) || flush}};
    end
    write_col_reg   <= col_reg;
    place_index_reg <= index_reg;
    place_lane_reg  <= lane_reg;
    place_end_reg   <= lane_reg + take[ZC_W-1:0];
    place_line_reg  <= line_reg;
  end

  wire [VEC_W-1:0] line_wide = {
    {(VEC_W - 256) {1'b0}}, place_line_reg >> {place_index_reg, 3'b000}
  };
  wire [VEC_W-1:0] placed = line_wide << {place_lane_reg, 3'b000};
  reg [VEC_W-1:0] acc_placed;
  integer lane;

  always @* begin
    for (lane = 0; lane < Z_LANES; lane = lane + 1) begin
      if (place_valid_reg && lane >= place_lane_reg && lane < place_end_reg) begin
        acc_placed[lane*8+:8] = placed[lane*8+:8];
      end else begin
        acc_placed[lane*8+:8] = acc_reg[lane*8+:8];
      end
    end
  end

  pud_ram_1r1w #(
      .DEPTH(68),
      .WIDTH(VEC_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (write_reg),
      .wr_addr(write_col_reg),
      .wr_data(acc_placed),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  assign busy = (state_reg != S_IDLE);
  assign done = block_end;
  assign full = (state_reg == S_FULL);
  assign columns = columns_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= S_IDLE;
      line_valid_reg <= 1'b0;
      line_last_reg  <= 1'b0;
      columns_reg    <= 7'd0;
      col_reg        <= 7'd0;
      lane_reg       <= {ZC_W{1'b0}};
      room_reg       <= {ZC_W{1'b0}};
      to_end_reg     <= 15'd0;
      to_gap_reg     <= 15'd0;
      gap_left_reg   <= 14'd0;
      index_reg      <= 6'd0;
    end else begin
      case (state_reg)
        S_IDLE: begin
          if (start) begin
            state_reg    <= S_FILL;
            col_reg      <= 7'd2;
            lane_reg     <= {ZC_W{1'b0}};
            room_reg     <= zc;
            to_end_reg   <= nf_len;
            to_gap_reg   <= {1'b0, kp} - {5'd0, zc, 1'b0};
            gap_left_reg <= f;
            zc_reg       <= zc;
            index_reg    <= 6'd0;
          end
        end
        S_FILL: begin
          if (do_skip) gap_left_reg <= gap_left_reg - skip;
          if (do_take) begin
            to_end_reg <= to_end_reg - take;
            to_gap_reg <= to_gap_reg - take;
            index_reg  <= index_reg + take[5:0];
          end
          if (col_full) begin
            lane_reg <= {ZC_W{1'b0}};
            room_reg <= zc_reg;
            col_reg  <= col_reg + 7'd1;
          end else begin
            lane_reg <= lane_next[ZC_W-1:0];
            room_reg <= room_reg - step;
          end
          if (line_pop) begin
            line_valid_reg <= 1'b1;
            line_last_reg  <= fifo_m_data[256];
            index_reg      <= 6'd0;
          end else if (line_used) begin
            line_valid_reg <= 1'b0;
          end
          if (block_end) begin
            state_reg   <= S_FULL;
            columns_reg <= col_reg + ((col_full || flush) ? 7'd1 : 7'd0);
          end
        end
        S_FULL: begin
          if (release_buffer) state_reg <= S_IDLE;
        end
        default: state_reg <= S_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    for (lane = 0; lane < Z_LANES; lane = lane + 1) begin
      if (!rst_n || acc_clear_reg[lane%CLEAR_COPIES]) begin
        acc_reg[lane*8+:8] <= 8'd0;
      end else begin
        acc_reg[lane*8+:8] <= acc_placed[lane*8+:8];
      end
    end
  end

  always @(posedge clk) begin
    if (line_pop) line_reg <= fifo_m_data[255:0];
  end

endmodule
