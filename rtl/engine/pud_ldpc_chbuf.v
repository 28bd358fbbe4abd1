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
  // The take is the least of the line, column, block and gap distances. The
  // distances are registers and every pairwise compare and difference runs
  // side by side, so the step is one compare deep instead of a chain of three.
  localparam DIST_W = 15;

  reg [5:0] line_left_reg;

  wire at_end = (to_end_reg == 15'd0);
  wire gap_open = (gap_left_reg != 14'd0);
  wire at_gap = gap_open && (to_gap_reg == 15'd0);

  wire [DIST_W-1:0] line_dist = {{(DIST_W - 6) {1'b0}}, line_left_reg};
  wire [DIST_W-1:0] room_dist = {{(DIST_W - ZC_W) {1'b0}}, room_reg};
  wire [DIST_W-1:0] end_dist = to_end_reg;
  wire [DIST_W-1:0] gap_dist = to_gap_reg;
  wire [DIST_W-1:0] gap_left_dist = {1'b0, gap_left_reg};

  wire room_lt_line = (room_dist < line_dist);
  wire line_lt_room = (line_dist < room_dist);
  wire end_lt_line = (end_dist < line_dist);
  wire line_lt_end = (line_dist < end_dist);
  wire end_lt_room = (end_dist < room_dist);
  wire room_lt_end = (room_dist < end_dist);
  wire gap_lt_line = gap_open && (gap_dist < line_dist);
  wire gap_lt_room = gap_open && (gap_dist < room_dist);
  wire gap_lt_end = gap_open && (gap_dist < end_dist);

  // One-hot choice, ties resolved as line, then room, then end, then gap
  wire take_gap = gap_lt_line && gap_lt_room && gap_lt_end;
  wire take_end = !take_gap && end_lt_line && end_lt_room;
  wire take_room = !take_gap && !take_end && room_lt_line;
  wire take_line = !take_gap && !take_end && !room_lt_line;

  wire line_is_least = !room_lt_line && !end_lt_line && !gap_lt_line;
  wire room_is_least = !line_lt_room && !end_lt_room && !gap_lt_room;
  wire end_is_least = !line_lt_end && !room_lt_end && !gap_lt_end;

  // The take never exceeds the 32 lanes of a line
  localparam TAKE_W = (ZC_W > 6) ? ZC_W : 6;
  wire [TAKE_W-1:0] take = ({TAKE_W{take_line}} & line_dist[TAKE_W-1:0]) |
                           ({TAKE_W{take_room}} & room_dist[TAKE_W-1:0]) |
                           ({TAKE_W{take_end}} & end_dist[TAKE_W-1:0]) |
                           ({TAKE_W{take_gap}} & gap_dist[TAKE_W-1:0]);

  // Distances after a take
  wire [DIST_W-1:0] end_after_take = ({DIST_W{take_line}} & (end_dist - line_dist)) |
                                     ({DIST_W{take_room}} & (end_dist - room_dist)) |
                                     ({DIST_W{take_gap}} & (end_dist - gap_dist));
  wire [DIST_W-1:0] gap_after_take = ({DIST_W{take_line}} & (gap_dist - line_dist)) |
                                     ({DIST_W{take_room}} & (gap_dist - room_dist)) |
                                     ({DIST_W{take_end}} & (gap_dist - end_dist));
  wire [ZC_W-1:0] room_after_take = ({ZC_W{take_line}} & (room_reg - line_dist[ZC_W-1:0])) |
                                    ({ZC_W{take_end}} & (room_reg - end_dist[ZC_W-1:0])) |
                                    ({ZC_W{take_gap}} & (room_reg - gap_dist[ZC_W-1:0]));

  // Line position after a take
  wire [5:0] line_left_after_take = ({6{take_room}} & (line_left_reg - room_dist[5:0])) |
                                    ({6{take_end}} & (line_left_reg - end_dist[5:0])) |
                                    ({6{take_gap}} & (line_left_reg - gap_dist[5:0]));
  wire [5:0] index_after_take = ({6{take_line}} & (index_reg + line_dist[5:0])) |
                                ({6{take_room}} & (index_reg + room_dist[5:0])) |
                                ({6{take_end}} & (index_reg + end_dist[5:0])) |
                                ({6{take_gap}} & (index_reg + gap_dist[5:0]));

  // Filler skip, the lesser of the gap left and the room
  wire gap_left_lt_room = (gap_left_dist < room_dist);
  wire [ZC_W-1:0] skip = gap_left_lt_room ? gap_left_reg[ZC_W-1:0] : room_reg;
  wire [13:0] gap_left_after_skip = gap_left_lt_room ? 14'd0 : gap_left_reg - {{(14 - ZC_W) {1'b0}}, room_reg};
  wire [ZC_W-1:0] room_after_skip = gap_left_lt_room ? room_reg - gap_left_reg[ZC_W-1:0] : {ZC_W{1'b0}};

  wire work = (state_reg == S_FILL) && line_valid_reg;
  wire do_skip = work && !at_end && at_gap;
  wire do_take = work && !at_end && !at_gap;
  wire [ZC_W-1:0] step = do_skip ? skip : (do_take ? take[ZC_W-1:0] : {ZC_W{1'b0}});

  // Lane after the step, summed for every choice beside the compares. A lane
  // plus its take never passes Zc, so ZC_W bits hold it.
  wire [ZC_W-1:0] lane_after_take = ({ZC_W{take_line}} & (lane_reg + line_dist[ZC_W-1:0])) |
                                    ({ZC_W{take_room}} & (lane_reg + room_reg)) |
                                    ({ZC_W{take_end}} & (lane_reg + end_dist[ZC_W-1:0])) |
                                    ({ZC_W{take_gap}} & (lane_reg + gap_dist[ZC_W-1:0]));
  wire [ZC_W-1:0] lane_after_skip = lane_reg + (gap_left_lt_room ? gap_left_reg[ZC_W-1:0] : room_reg);
  wire [ZC_W-1:0] lane_next = do_skip ? lane_after_skip : (do_take ? lane_after_take : lane_reg);

  wire col_full = do_skip ? !gap_left_lt_room : (do_take ? room_is_least : (room_reg == {ZC_W{1'b0}}));
  wire [ZC_W-1:0] room_next = do_skip ? room_after_skip : (do_take ? room_after_take : room_reg);
  wire line_used = work && (at_end || (do_take && (line_is_least || end_is_least)));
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
  // The lane sum is 0 only when both of its terms are
  wire flush = block_end && !col_full && ((lane_reg != {ZC_W{1'b0}}) || (step != {ZC_W{1'b0}}));

  // Column count at the block end, from registers alone
  // At the block end the last column is counted when it is full or holds a
  // lane. With a take this is a lane already placed, an empty room (the column
  // is full) or a nonzero take, which needs only lanes left in the line,
  // because the take is the least distance and the room is then nonzero. So
  // the count does not wait for the compares.
  wire [6:0] col_plus_one = col_reg + 7'd1;
  wire count_last_column = (lane_reg != {ZC_W{1'b0}}) || (room_reg == {ZC_W{1'b0}}) ||
                           (do_take && (line_left_reg != 6'd0));
  reg place_valid_reg;
  reg write_reg;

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
    place_end_reg   <= {1'b0, lane_after_take};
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
      line_left_reg  <= 6'd32;
    end else begin
      case (state_reg)
        S_IDLE: begin
          if (start) begin
            state_reg     <= S_FILL;
            col_reg       <= 7'd2;
            lane_reg      <= {ZC_W{1'b0}};
            room_reg      <= zc;
            to_end_reg    <= nf_len;
            to_gap_reg    <= {1'b0, kp} - {5'd0, zc, 1'b0};
            gap_left_reg  <= f;
            zc_reg        <= zc;
            index_reg     <= 6'd0;
            line_left_reg <= 6'd32;
          end
        end
        S_FILL: begin
          if (do_skip) gap_left_reg <= gap_left_after_skip;
          if (do_take) begin
            to_end_reg    <= end_after_take;
            to_gap_reg    <= gap_after_take;
            index_reg     <= index_after_take;
            line_left_reg <= line_left_after_take;
          end
          if (col_full) begin
            lane_reg <= {ZC_W{1'b0}};
            room_reg <= zc_reg;
            col_reg  <= col_plus_one;
          end else begin
            lane_reg <= lane_next;
            room_reg <= room_next;
          end
          if (line_pop) begin
            line_valid_reg <= 1'b1;
            line_last_reg  <= fifo_m_data[256];
            index_reg      <= 6'd0;
            line_left_reg  <= 6'd32;
          end else if (line_used) begin
            line_valid_reg <= 1'b0;
          end
          if (block_end) begin
            state_reg   <= S_FULL;
            columns_reg <= count_last_column ? col_plus_one : col_reg;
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
