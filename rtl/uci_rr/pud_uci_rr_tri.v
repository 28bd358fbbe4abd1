// Polar triangle staging and row flush of one UCI class
//
// We count the polar LLRs of each segment down the columns of the coded-bit
// triangle and write them, up to four columns per cycle, into a staging
// buffer of 16 columns (two of them, used in turn). As soon as a row of the
// current 16 columns is complete, the flush reads it back as a run of
// consecutive e indices for the segment buffer.
`include "pud_defs.vh"

// The FIFO status outputs that we do not need are left open.
// verilator lint_off PINCONNECTEMPTY

module pud_uci_rr_tri #(
    parameter LLR_LANES = 16,
    parameter CNT_W = $clog2(LLR_LANES + 1)
) (
    input  wire                            clk,
    input  wire                            rst_n,
    // Job start
    input  wire                            start,
    input  wire [                     7:0] start_t,
    input  wire [                    13:0] start_e,
    input  wire                            start_two_seg,
    input  wire [                     3:0] start_nlog2,
    input  wire [                     1:0] start_rm_type,
    input  wire [          `PUD_TAG_W-1:0] start_tag,
    input  wire [         `PUD_SLOT_W-1:0] start_slot,
    output wire                            job_ready,
    // Class stream, valid only while the job is open
    input  wire                            s_valid,
    output wire                            s_ready,
    input  wire [LLR_LANES*`PUD_LLR_W-1:0] s_data,
    input  wire [               CNT_W-1:0] s_cnt,
    input  wire                            s_last,
    output wire                            job_in_done,
    // Segment records, one per segment at its first LLR
    output wire                            m_seg_valid,
    input  wire                            m_seg_ready,
    output wire [                    41:0] m_seg_data,
    // Row runs, slot 0 from an even row, slot 1 from an odd row
    input  wire                            run_allow,
    input  wire                            seg_done,
    output wire [                     1:0] run_valid,
    output wire [                    27:0] run_e,
    output wire [                     9:0] run_n,
    output wire [                   255:0] run_values,
    output wire                            run_seg_end,
    output wire                            busy
);

  localparam BANKS = 64;
  localparam BANK_DEPTH = 64;

  // Job parameters
  reg                   active_reg;
  reg [            2:0] setup_reg;
  reg [            7:0] t_reg;
  reg [           13:0] e_reg;
  reg                   two_seg_reg;
  reg [            3:0] nlog2_reg;
  reg [            1:0] rm_type_reg;
  reg [ `PUD_TAG_W-1:0] tag_reg;
  reg [`PUD_SLOT_W-1:0] slot_reg;
  reg [           13:0] tri_size_reg;
  reg [            7:0] z_reg;
  reg [            7:0] ie_reg;
  reg [            7:0] ce_reg;

  // Ingest position
  reg                   seg_reg;
  reg                   discard_reg;
  reg                   seg_first_reg;
  reg                   restart_reg;
  reg [            7:0] col_reg;
  reg [            7:0] row_reg;
  reg                   group_open_reg;
  reg                   sbuf_reg;
  reg [      CNT_W-1:0] lane_start_reg;
  reg                   fresh_reg;
  reg [      CNT_W-1:0] left_reg;
  reg [            1:0] buf_busy_reg;

  assign job_ready = !active_reg;

  // Triangle shape, from the empty positions Z = T (T + 1) / 2 - E
  reg     [7:0] m_count;
  reg     [7:0] m_area;
  reg     [7:0] area;
  integer       step;

  always @(*) begin
    m_count = 8'd0;
    m_area  = 8'd0;
    for (step = 1; step < 16; step = step + 1) begin
      area = step[7:0] * (step[7:0] + 8'd1) / 8'd2;
      if (area <= z_reg) begin
        m_count = step[7:0];
        m_area  = area;
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // T (T + 1) is even, and Z is below T
  wire [14:0] tri_double = {7'd0, t_reg} * ({7'd0, t_reg} + 15'd1);
  wire [13:0] z_full = tri_size_reg - e_reg;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (start) begin
      t_reg <= start_t;
      e_reg <= start_e;
      two_seg_reg <= start_two_seg;
      nlog2_reg <= start_nlog2;
      rm_type_reg <= start_rm_type;
      tag_reg <= start_tag;
      slot_reg <= start_slot;
    end
    tri_size_reg <= tri_double[14:1];
    z_reg <= z_full[7:0];
    if (setup_reg == 3'd3) begin
      ie_reg <= t_reg - 8'd1 - m_count;
      ce_reg <= m_count - (z_reg - m_area);
    end
  end

  function [7:0] col_len;
    input [8:0] column;
    input [7:0] t;
    input [7:0] ie;
    input [7:0] ce;
    reg [7:0] rest;
    begin
      rest = t - column[7:0];
      if (column >= {1'b0, t}) col_len = 8'd0;
      else col_len = ((rest < ie) ? rest : ie) + {7'd0, column <= {1'b0, ce}};
    end
  endfunction

  // Chunk of the current group, at most four columns. The bounds of the
  // current and the next four columns (the lanes up to the end of each, from
  // the current position) are kept in registers, so the loop from one chunk
  // to the next holds only the comparisons, the take and one subtraction.
  reg [9:0] bound_reg[1:5];
  reg [9:0] base_bound_reg[1:5];
  reg [13:0] seg_rest_reg;
  reg [4:0] seg_low_reg;

  // Distances from the current column to the last column and to cE, kept as
  // 9-bit two's complement numbers, give the lengths of the columns ahead
  // without an adder on the column index
  reg [8:0] to_t_reg;
  reg [8:0] to_ce_reg;
  reg [7:0] ahead[5:12];
  integer ahead_index;

  function [7:0] ahead_len;
    input [8:0] to_t;
    input [8:0] to_ce;
    input [3:0] distance;
    input [7:0] ie;
    reg [7:0] rest;
    begin
      rest = to_t[7:0] - {4'd0, distance};
      if (to_t[8] || to_t[7:0] <= {4'd0, distance}) ahead_len = 8'd0;
      else
        ahead_len = ((rest < ie) ? rest : ie) + {7'd0, !to_ce[8] && to_ce[7:0] >= {4'd0, distance}};
    end
  endfunction

  always @(*) begin
    for (ahead_index = 5; ahead_index <= 12; ahead_index = ahead_index + 1) begin
      ahead[ahead_index] = ahead_len(to_t_reg, to_ce_reg, ahead_index[3:0], ie_reg);
    end
  end

  wire             running = active_reg && (setup_reg == 3'd0);
  wire [      9:0] bound1 = bound_reg[1];
  wire [      9:0] bound2 = bound_reg[2];
  wire [      9:0] bound3 = bound_reg[3];
  wire [      9:0] bound4 = bound_reg[4];
  wire [      3:0] local_col = col_reg[3:0];
  wire [      4:0] to_group_end = 5'd16 - local_col;
  wire             cur_buf = group_open_reg ? sbuf_reg : !sbuf_reg;
  wire             need_open = !group_open_reg;
  wire             next_busy = buf_busy_reg[!cur_buf];
  wire             seg_first = seg_first_reg;
  // Lanes left in the group: all of a fresh group, else a registered count
  wire [CNT_W-1:0] avail = fresh_reg ? s_cnt : left_reg;

  // The take is the least of the lanes left, the rest of the segment (held
  // as min(rest, 31)) and the column limit. The columns it completes come
  // from the same comparisons, in parallel.
  reg  [      2:0] limit_cols;
  reg  [      9:0] col_limit;

  always @(*) begin
    limit_cols = 3'd4;
    if (next_busy && to_group_end <= 5'd3) limit_cols = to_group_end[2:0];
    case (limit_cols)
      3'd1: col_limit = bound1;
      3'd2: col_limit = bound2;
      3'd3: col_limit = bound3;
      default: col_limit = bound4;
    endcase
  end

  wire stall = (need_open && buf_busy_reg[cur_buf]) || (seg_first && !m_seg_ready) || restart_reg;
  wire [9:0] avail_ten = {{(10 - CNT_W) {1'b0}}, avail};
  wire [9:0] seg_ten = {5'd0, seg_low_reg};
  // Compare against every bound and select by the limit afterwards, so the
  // buffer state that sets the limit runs beside the comparators
  wire [4:1] avail_within = {
    avail_ten <= bound4, avail_ten <= bound3, avail_ten <= bound2, avail_ten <= bound1
  };
  wire [4:1] rest_within = {
    seg_ten <= bound4, seg_ten <= bound3, seg_ten <= bound2, seg_ten <= bound1
  };
  wire [4:1] limit_pick = {
    limit_cols == 3'd4, limit_cols == 3'd3, limit_cols == 3'd2, limit_cols == 3'd1
  };
  wire avail_first = (avail_ten <= seg_ten) && |(avail_within & limit_pick);
  wire rest_first = |(rest_within & limit_pick);
  // verilator lint_off UNUSEDSIGNAL
  // Never above the lanes left in the group
  wire [9:0] take_min = avail_first ? avail_ten : rest_first ? seg_ten : col_limit;
  // verilator lint_on UNUSEDSIGNAL
  reg [2:0] cols_done;

  always @(*) begin
    cols_done = 3'd0;
    if (avail_ten >= bound1 && seg_ten >= bound1) cols_done = 3'd1;
    if (avail_ten >= bound2 && seg_ten >= bound2 && limit_cols >= 3'd2) cols_done = 3'd2;
    if (avail_ten >= bound3 && seg_ten >= bound3 && limit_cols >= 3'd3) cols_done = 3'd3;
    if (avail_ten >= bound4 && seg_ten >= bound4 && limit_cols >= 3'd4) cols_done = 3'd4;
  end

  wire [CNT_W-1:0] take = (discard_reg) ? avail : stall ? {CNT_W{1'b0}} : take_min[CNT_W-1:0];
  wire [9:0] take_wide = {{(10 - CNT_W) {1'b0}}, take};
  wire do_chunk = running && s_valid && !discard_reg && !stall;
  wire beat_done = running && s_valid && (take == avail);
  wire seg_done_now = do_chunk && ({{(5 - CNT_W + 1) {1'b0}}, take} == {1'b0, seg_low_reg});

  assign s_ready = beat_done;
  assign job_in_done = beat_done && s_last;
  assign m_seg_valid = do_chunk && seg_first;
  assign m_seg_data = {
    seg_reg, seg_reg == two_seg_reg, nlog2_reg, e_reg, rm_type_reg, tag_reg, slot_reg
  };

  // Position after the chunk
  reg [9:0] done_bound;

  always @(*) begin
    case (cols_done)
      3'd1: done_bound = bound1;
      3'd2: done_bound = bound2;
      3'd3: done_bound = bound3;
      default: done_bound = bound4;
    endcase
  end

  wire [7:0] col_after = col_reg + {5'd0, cols_done};
  // Bounds after the chunk: bound j of the next chunk is reach(k + j - 1) less
  // the take, k being the columns completed and reach(m) the lanes from the
  // current position to the end of column col + m. The lengths of columns
  // col + 5 to col + 8 are kept in a registered window that shifts by k, so
  // the column lengths are formed outside the loop.
  reg [7:0] window_reg[5:8];
  reg [7:0] base_window_reg[5:8];
  reg [7:0] window_after[5:8];
  reg [9:0] reach[0:8];
  reg [9:0] bound_after[1:5];
  integer bound_index;
  integer advance;

  always @(*) begin
    for (bound_index = 5; bound_index <= 8; bound_index = bound_index + 1) begin
      window_after[bound_index] = ahead[bound_index];
      for (advance = 1; advance <= 4; advance = advance + 1) begin
        if (cols_done == advance[2:0]) window_after[bound_index] = ahead[advance+bound_index];
      end
    end
  end

  // Each bound is formed for every advance and every source of the take in
  // parallel, and only then selected, to keep the late lane count and the
  // column limit off the subtractor inputs. A take cut by the column limit
  // always completes exactly limit_cols columns, so that case is formed per
  // limit from the registered bounds.
  reg [9:0] less_avail[0:24];
  reg [9:0] less_rest[0:24];
  reg [9:0] less_limit[0:19];
  reg [9:0] limit_after[1:5];
  integer limit;

  always @(*) begin
    for (bound_index = 0; bound_index <= 4; bound_index = bound_index + 1) begin
      reach[bound_index] = bound_reg[bound_index+1];
    end
    reach[5] = bound_reg[5] + {2'd0, window_reg[5]};
    reach[6] = bound_reg[5] + ({2'd0, window_reg[5]} + {2'd0, window_reg[6]});
    reach[7] = reach[6] + {2'd0, window_reg[7]};
    reach[8] = reach[6] + ({2'd0, window_reg[7]} + {2'd0, window_reg[8]});

    for (bound_index = 1; bound_index <= 5; bound_index = bound_index + 1) begin
      for (advance = 0; advance <= 4; advance = advance + 1) begin
        less_avail[bound_index*5+advance-5] = reach[advance+bound_index-1] - avail_ten;
        less_rest[bound_index*5+advance-5]  = reach[advance+bound_index-1] - seg_ten;
      end
      for (limit = 1; limit <= 4; limit = limit + 1) begin
        less_limit[limit*5+bound_index-6] = reach[limit+bound_index-1] - bound_reg[limit];
      end
    end

    for (bound_index = 1; bound_index <= 5; bound_index = bound_index + 1) begin
      limit_after[bound_index] = less_limit[bound_index+14];
      for (limit = 1; limit <= 3; limit = limit + 1) begin
        if (limit_cols == limit[2:0]) limit_after[bound_index] = less_limit[limit*5+bound_index-6];
      end
      bound_after[bound_index] = limit_after[bound_index];
      for (advance = 0; advance <= 4; advance = advance + 1) begin
        if (cols_done == advance[2:0]) begin
          if (avail_first) bound_after[bound_index] = less_avail[bound_index*5+advance-5];
          else if (rest_first) bound_after[bound_index] = less_rest[bound_index*5+advance-5];
        end
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // Rows stay below 128
  wire [9:0] row_wide = (cols_done == 3'd0) ? {2'd0, row_reg} + take_wide : take_wide - done_bound;
  // verilator lint_on UNUSEDSIGNAL
  wire [7:0] row_after = row_wide[7:0];
  wire left_group = (col_after[7:4] != col_reg[7:4]);
  wire into_next = (to_group_end <= 5'd3) && (take_wide > ((to_group_end == 5'd1) ? bound1 :
                                                      (to_group_end == 5'd2) ? bound2 : bound3));
  wire open_now = do_chunk && (need_open || into_next);
  wire open_buf = need_open ? cur_buf : !cur_buf;
  wire [2:0] open_group = need_open ? col_reg[6:4] : col_reg[6:4] + 3'd1;
  wire group_open_after = !seg_done_now && (into_next || (!left_group && do_chunk) ||
                                            (group_open_reg && !left_group));
  wire sbuf_after = (into_next || need_open) ? open_buf : sbuf_reg;

  // Buffers left by this chunk
  reg [1:0] close_now;

  always @(*) begin
    close_now = 2'b00;
    if (do_chunk) begin
      if (left_group || seg_done_now) close_now[cur_buf] = 1'b1;
      if (into_next && seg_done_now) close_now[!cur_buf] = 1'b1;
    end
  end

  // Ingest registers
  wire [1:0] buf_release;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      setup_reg <= 3'd0;
      seg_reg <= 1'b0;
      discard_reg <= 1'b0;
      seg_first_reg <= 1'b1;
      restart_reg <= 1'b0;
      col_reg <= 8'd0;
      row_reg <= 8'd0;
      group_open_reg <= 1'b0;
      sbuf_reg <= 1'b1;
      lane_start_reg <= {CNT_W{1'b0}};
      fresh_reg <= 1'b1;
      left_reg <= {CNT_W{1'b0}};
      buf_busy_reg <= 2'b00;
    end else begin
      if (start) begin
        active_reg <= 1'b1;
        setup_reg <= 3'd5;
        seg_reg <= 1'b0;
        discard_reg <= 1'b0;
        seg_first_reg <= 1'b1;
        col_reg <= 8'd0;
        row_reg <= 8'd0;
        group_open_reg <= 1'b0;
      end else if (setup_reg != 3'd0) begin
        setup_reg <= setup_reg - 3'd1;
      end

      if (running && s_valid) begin
        lane_start_reg <= beat_done ? {CNT_W{1'b0}} : lane_start_reg + take;
        fresh_reg <= beat_done;
        left_reg <= avail - take;
        if (job_in_done) active_reg <= 1'b0;
      end

      // The loop registers of a new segment are loaded in the cycle after
      // the end of the last one, which is a stall, to keep the late segment
      // end off their inputs
      restart_reg <= seg_done_now;

      if (do_chunk) begin
        group_open_reg <= group_open_after;
        sbuf_reg <= sbuf_after;
        seg_first_reg <= seg_done_now;
        col_reg <= col_after;
        row_reg <= row_after;
        if (seg_done_now) begin
          seg_reg <= 1'b1;
          if (seg_reg || !two_seg_reg) discard_reg <= 1'b1;
        end
      end else if (restart_reg) begin
        col_reg <= 8'd0;
        row_reg <= 8'd0;
      end

      buf_busy_reg <= (buf_busy_reg & ~buf_release) |
          ({open_now && open_buf, open_now && !open_buf});
    end
  end

  // Bounds at the start of a segment, formed at setup
  wire [13:0] seg_rest_after = seg_rest_reg - {{(14 - CNT_W) {1'b0}}, take};
  reg [7:0] first_len_reg[0:8];
  reg [9:0] first_bound[1:5];

  always @(posedge clk) begin
    if (setup_reg == 3'd2) begin
      for (bound_index = 0; bound_index <= 8; bound_index = bound_index + 1) begin
        first_len_reg[bound_index] <= col_len(bound_index[8:0], t_reg, ie_reg, ce_reg);
      end
    end
  end

  always @(*) begin
    first_bound[1] = {2'd0, first_len_reg[0]};
    for (bound_index = 2; bound_index <= 5; bound_index = bound_index + 1) begin
      first_bound[bound_index] = first_bound[bound_index-1] + {2'd0, first_len_reg[bound_index-1]};
    end
  end

  always @(posedge clk) begin
    if (setup_reg == 3'd1) begin
      for (bound_index = 1; bound_index <= 5; bound_index = bound_index + 1) begin
        base_bound_reg[bound_index] <= first_bound[bound_index];
        bound_reg[bound_index] <= first_bound[bound_index];
      end
      for (bound_index = 5; bound_index <= 8; bound_index = bound_index + 1) begin
        base_window_reg[bound_index] <= first_len_reg[bound_index];
        window_reg[bound_index] <= first_len_reg[bound_index];
      end
      seg_rest_reg <= e_reg;
      seg_low_reg <= (e_reg < 14'd31) ? e_reg[4:0] : 5'd31;
      to_t_reg <= {1'b0, t_reg};
      to_ce_reg <= {1'b0, ce_reg};
    end else if (restart_reg) begin
      for (bound_index = 1; bound_index <= 5; bound_index = bound_index + 1) begin
        bound_reg[bound_index] <= base_bound_reg[bound_index];
      end
      for (bound_index = 5; bound_index <= 8; bound_index = bound_index + 1) begin
        window_reg[bound_index] <= base_window_reg[bound_index];
      end
      seg_rest_reg <= e_reg;
      seg_low_reg <= (e_reg < 14'd31) ? e_reg[4:0] : 5'd31;
      to_t_reg <= {1'b0, t_reg};
      to_ce_reg <= {1'b0, ce_reg};
    end else if (do_chunk) begin
      to_t_reg  <= to_t_reg - {6'd0, cols_done};
      to_ce_reg <= to_ce_reg - {6'd0, cols_done};
      for (bound_index = 1; bound_index <= 5; bound_index = bound_index + 1) begin
        bound_reg[bound_index] <= bound_after[bound_index];
      end
      for (bound_index = 5; bound_index <= 8; bound_index = bound_index + 1) begin
        window_reg[bound_index] <= window_after[bound_index];
      end
      seg_rest_reg <= seg_rest_after;
      seg_low_reg  <= (seg_rest_after < 14'd31) ? seg_rest_after[4:0] : 5'd31;
    end
  end

  // Lane targets of the chunk
  reg [LLR_LANES-1:0] lane_write;
  reg [6:0] lane_row[0:LLR_LANES-1];
  reg [3:0] lane_col[0:LLR_LANES-1];
  reg lane_buf[0:LLR_LANES-1];
  reg [CNT_W-1:0] rel;
  reg [9:0] rel_wide;
  reg [2:0] lane_cols;
  reg [9:0] lane_bound;
  // verilator lint_off UNUSEDSIGNAL
  reg [9:0] lane_row_wide;
  // verilator lint_on UNUSEDSIGNAL
  reg [4:0] col_sum;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < LLR_LANES; lane = lane + 1) begin
      rel = lane[CNT_W-1:0] - lane_start_reg;
      lane_write[lane] = do_chunk && (lane[CNT_W-1:0] >= lane_start_reg) && (rel < take);
      rel_wide = {{(10 - CNT_W) {1'b0}}, rel};
      lane_cols = {2'd0, rel_wide >= bound1} + {2'd0, rel_wide >= bound2} +
          {2'd0, rel_wide >= bound3};
      case (lane_cols)
        3'd1: lane_bound = bound1;
        3'd2: lane_bound = bound2;
        default: lane_bound = bound3;
      endcase
      lane_row_wide = (lane_cols == 3'd0) ? {2'd0, row_reg} + rel_wide : rel_wide - lane_bound;
      lane_row[lane] = lane_row_wide[6:0];
      col_sum = {1'b0, local_col} + {2'd0, lane_cols};
      lane_col[lane] = col_sum[3:0];
      lane_buf[lane] = col_sum[4] ? !cur_buf : cur_buf;
    end
  end

  reg [LLR_LANES-1:0] wr_lane_reg;
  reg [6:0] wr_row_reg[0:LLR_LANES-1];
  reg [3:0] wr_col_reg[0:LLR_LANES-1];
  reg wr_buf_reg[0:LLR_LANES-1];
  reg [`PUD_LLR_W-1:0] wr_value_reg[0:LLR_LANES-1];

  always @(posedge clk) begin
    if (!rst_n) wr_lane_reg <= {LLR_LANES{1'b0}};
    else wr_lane_reg <= lane_write;
  end

  always @(posedge clk) begin
    for (lane = 0; lane < LLR_LANES; lane = lane + 1) begin
      wr_row_reg[lane]   <= lane_row[lane];
      wr_col_reg[lane]   <= lane_col[lane];
      wr_buf_reg[lane]   <= lane_buf[lane];
      wr_value_reg[lane] <= s_data[lane*`PUD_LLR_W+:`PUD_LLR_W];
    end
  end

  // Committed position, one cycle behind the chunk to match the bank write
  reg [1:0] close_reg;
  reg [1:0] closed_reg;
  reg       pos_valid_reg;
  reg       pos_buf_reg;
  reg [7:0] pos_col_reg;
  reg [7:0] pos_row_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      close_reg <= 2'b00;
      closed_reg <= 2'b00;
      pos_valid_reg <= 1'b0;
    end else begin
      close_reg <= close_now;
      closed_reg <= (closed_reg | close_reg) & ~{open_now && open_buf, open_now && !open_buf};
      pos_valid_reg <= group_open_reg;
    end
  end

  always @(posedge clk) begin
    pos_buf_reg <= sbuf_reg;
    pos_col_reg <= col_reg;
    pos_row_reg <= row_reg;
  end

  // Staging banks
  reg [BANKS-1:0] bank_wr_en;
  reg [5:0] bank_wr_addr[0:BANKS-1];
  reg [`PUD_LLR_W-1:0] bank_wr_data[0:BANKS-1];
  reg [BANKS-1:0] bank_rd_en;
  reg [5:0] bank_rd_addr[0:BANKS-1];
  wire [`PUD_LLR_W-1:0] bank_rd_data[0:BANKS-1];
  reg [3:0] lane_bank_low;
  integer bank;

  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      bank_wr_en[bank]   = 1'b0;
      bank_wr_addr[bank] = 6'd0;
      bank_wr_data[bank] = {`PUD_LLR_W{1'b0}};
      for (lane = 0; lane < LLR_LANES; lane = lane + 1) begin
        lane_bank_low = wr_row_reg[lane][3:0] + wr_col_reg[lane];
        if (wr_lane_reg[lane] && {wr_col_reg[lane][1:0], lane_bank_low} == bank[5:0]) begin
          bank_wr_en[bank]   = 1'b1;
          bank_wr_addr[bank] = {wr_buf_reg[lane], wr_row_reg[lane][6:2]};
          bank_wr_data[bank] = wr_value_reg[lane];
        end
      end
    end
  end

  genvar bank_index;
  generate
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin : g_bank
      pud_ram_1r1w #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(`PUD_LLR_W),
          .MACRO(1)
      ) u_bank (
          .clk    (clk),
          .wr_en  (bank_wr_en[bank_index]),
          .wr_addr(bank_wr_addr[bank_index]),
          .wr_data(bank_wr_data[bank_index]),
          .rd_en  (bank_rd_en[bank_index]),
          .rd_addr(bank_rd_addr[bank_index]),
          .rd_data(bank_rd_data[bank_index])
      );
    end
  endgenerate

  // Flush of complete rows
  wire flush_busy;
  wire [BANKS-1:0] flush_rd_en;
  wire [BANKS*6-1:0] flush_rd_addr;
  wire [BANKS*`PUD_LLR_W-1:0] flush_rd_data;

  genvar flat_bank;
  generate
    for (flat_bank = 0; flat_bank < BANKS; flat_bank = flat_bank + 1) begin : g_flat
      assign flush_rd_data[flat_bank*`PUD_LLR_W+:`PUD_LLR_W] = bank_rd_data[flat_bank];
    end
  endgenerate

  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      bank_rd_en[bank]   = flush_rd_en[bank];
      bank_rd_addr[bank] = flush_rd_addr[bank*6+:6];
    end
  end

  pud_uci_rr_flush u_flush (
      .clk         (clk),
      .rst_n       (rst_n),
      .open_valid  (open_now),
      .open_buf    (open_buf),
      .open_group  (open_group),
      .open_t      (t_reg),
      .open_ie     (ie_reg),
      .open_ce     (ce_reg),
      .closed      (closed_reg),
      .pos_valid   (pos_valid_reg),
      .pos_buf     (pos_buf_reg),
      .pos_col     (pos_col_reg),
      .pos_row     (pos_row_reg),
      .buf_release (buf_release),
      .bank_rd_en  (flush_rd_en),
      .bank_rd_addr(flush_rd_addr),
      .bank_rd_data(flush_rd_data),
      .run_allow   (run_allow),
      .seg_done    (seg_done),
      .run_valid   (run_valid),
      .run_e       (run_e),
      .run_n       (run_n),
      .run_values  (run_values),
      .run_seg_end (run_seg_end),
      .busy        (flush_busy)
  );

  assign busy = active_reg || flush_busy;

endmodule
