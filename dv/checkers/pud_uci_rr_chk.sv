// UCI rate recovery: port rules and internal invariants
`include "pud_defs.vh"

module pud_uci_rr_chk #(
    parameter LLR_LANES = 16,
    parameter UCI_LANES = 32,
    parameter CNT_W = 5
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            s_job_valid,
    input wire                            s_job_ready,
    input wire                            s_llr_valid,
    input wire                            s_llr_ready,
    input wire [LLR_LANES*`PUD_LLR_W-1:0] s_llr_data,
    input wire [               CNT_W-1:0] s_llr_cnt,
    input wire                            m_axis_tvalid,
    input wire                            m_axis_tready,
    input wire [           UCI_LANES-1:0] m_axis_tkeep,
    input wire [     `PUD_UCI_USER_W-1:0] m_axis_tuser,
    input wire                            m_axis_tlast,
    input wire                            done_valid,
    input wire                            quiesce,
    input wire                            idle
);

  // Packet framing
  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tlast |-> &m_axis_tkeep)
  else $error("uci_rr: partial tkeep before the last beat");

  a_keep_first :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> m_axis_tkeep[0])
  else $error("uci_rr: beat without lane 0");

  a_abort_closes :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tuser[`PUD_UCI_USER_ABORT] |-> m_axis_tlast)
  else $error("uci_rr: abort flag on a beat without tlast");

  reg packet_open_reg;
  reg [16:0] packet_user_reg;

  always @(posedge clk) begin
    if (!rst_n) packet_open_reg <= 1'b0;
    else if (m_axis_tvalid && m_axis_tready) begin
      packet_open_reg <= !m_axis_tlast;
      packet_user_reg <= m_axis_tuser[16:0];
    end
  end

  a_user_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && packet_open_reg |-> m_axis_tuser[16:0] == packet_user_reg)
  else $error("uci_rr: tag or segment changed inside a packet");

  // Inputs and control
  a_cnt_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_llr_valid |-> s_llr_cnt != 0 && s_llr_cnt <= LLR_LANES)
  else $error("uci_rr: LLR group count out of range");

  reg llr_in_range;
  integer lane;

  always @(*) begin
    llr_in_range = 1'b1;
    for (lane = 0; lane < LLR_LANES; lane = lane + 1) begin
      if (lane < s_llr_cnt && s_llr_data[lane*`PUD_LLR_W+:`PUD_LLR_W] == 8'h80) llr_in_range = 1'b0;
    end
  end

  a_llr_range :
  assert property (@(posedge clk) disable iff (!rst_n) s_llr_valid |-> llr_in_range)
  else $error("uci_rr: LLR of -128 on the class stream");

  c_job_in_quiesce :
  cover property (@(posedge clk) disable iff (!rst_n) quiesce && s_job_valid && s_job_ready);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !m_axis_tvalid)
  else $error("uci_rr: idle with a beat offered");

  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_job_ready && !s_llr_ready && !done_valid)
  else $error("uci_rr: ready or done during reset");

  a_done_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(done_valid))
  else $error("uci_rr: done unknown");

  c_abort :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tready && m_axis_tuser[`PUD_UCI_USER_ABORT]);

  c_stall_in_packet :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready && packet_open_reg);

endmodule

module pud_uci_rr_tri_chk #(
    parameter LLR_LANES = 16
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [LLR_LANES-1:0] wr_lane,
    input wire [          6:0] wr_row     [0:LLR_LANES-1],
    input wire [          3:0] wr_col     [0:LLR_LANES-1],
    input wire                 wr_buf     [0:LLR_LANES-1],
    input wire [          3:0] wr_bank_low[0:LLR_LANES-1],
    input wire [          1:0] buf_busy,
    input wire                 running,
    input wire                 restart,
    input wire [          7:0] t,
    input wire [          7:0] ie,
    input wire [          7:0] ce,
    input wire [         13:0] e,
    input wire [          7:0] col,
    input wire [          9:0] pos,
    input wire [          9:0] ends       [0:4],
    input wire                 chunk,
    input wire                 avail_first,
    input wire                 seg_done,
    input wire [          2:0] limit_cols
);

  // Column lengths of the triangle, from its shape
  function [7:0] length;
    input [8:0] column;
    input [7:0] last;
    input [7:0] height;
    input [7:0] tall;
    reg [7:0] rest;
    begin
      rest = last - column[7:0];
      if (column >= {1'b0, last}) length = 8'd0;
      else length = ((rest < height) ? rest : height) + {7'd0, column <= {1'b0, tall}};
    end
  endfunction

  // The window steps of the ends (positions modulo 1024) follow the shape,
  // except in the cycle that reloads them for a new segment
  reg window_ok;
  integer step;

  always @(*) begin
    window_ok = 1'b1;
    for (step = 0; step < 4; step = step + 1) begin
      if (ends[step+1] - ends[step] != {2'd0, length({1'b0, col} + step[8:0], t, ie, ce)})
        window_ok = 1'b0;
    end
  end

  a_window :
  assert property (@(posedge clk) disable iff (!rst_n) running && !restart |-> window_ok)
  else $error("uci_rr: column end window out of step at column %0d", col);

  // The position lies inside the current column, or at its start past the
  // last column
  wire [9:0] row = pos - ends[0];

  a_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      running && !restart |-> row < ends[1] - ends[0] || (row == 0 && col >= t))
  else $error("uci_rr: position %0d outside column %0d", pos, col);

  // Every segment ends at E
  a_segment_end :
  assert property (@(posedge clk) disable iff (!rst_n) seg_done |=> pos == e[9:0])
  else $error("uci_rr: segment ended at position %0d", pos);

  c_limit_short :
  cover property (@(posedge clk) disable iff (!rst_n) chunk && !avail_first && limit_cols != 3'd4);

  // Staging writes of one cycle never share a bank, and land in a claimed buffer
  reg [5:0] bank_a;
  reg [5:0] bank_b;
  reg [3:0] low;
  integer first;
  integer second;

  always @(posedge clk) begin
    if (rst_n) begin
      for (first = 0; first < LLR_LANES; first = first + 1) begin
        if (wr_lane[first]) begin
          a_claimed :
          assert (buf_busy[wr_buf[first]])
          else $error("uci_rr: staging write into a free buffer");
          low = wr_row[first][3:0] + wr_col[first];
          a_bank_key :
          assert (wr_bank_low[first] == low)
          else $error("uci_rr: lane %0d maps to bank %0d, row and column give %0d", first,
                      wr_bank_low[first], low);
          bank_a = {wr_col[first][1:0], low};
          for (second = first + 1; second < LLR_LANES; second = second + 1) begin
            low = wr_row[second][3:0] + wr_col[second];
            bank_b = {wr_col[second][1:0], low};
            if (wr_lane[second]) begin
              a_stage_bank :
              assert (bank_a != bank_b)
              else
                $error("uci_rr: lanes %0d and %0d write staging bank %0d", first, second, bank_a);
            end
          end
        end
      end
    end
  end

endmodule

module pud_uci_rr_flush_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       desc_push,
    input wire       desc_ready,
    input wire       flush_a,
    input wire       flush_b,
    input wire       group_done,
    input wire [7:0] top_row,
    input wire       head_valid,
    input wire       loaded,
    input wire [2:0] group,
    input wire [7:0] t,
    input wire [7:0] ie,
    input wire [7:0] ce,
    input wire [7:0] row_a,
    input wire [7:0] end_a,
    input wire [7:0] end_b
);

  // Last column of a row inside the group, from the triangle shape. Every
  // input is an argument, so the property samples all of them.
  function automatic [7:0] last_column(input [7:0] row, input [7:0] side, input [7:0] last_row,
                                       input [7:0] last_row_end, input [2:0] group_index);
    int full_end;
    int group_end;
    full_end  = (row == last_row) ? int'(last_row_end) : int'(side) - 1 - int'(row);
    group_end = int'(group_index) * 16 + 15;
    last_column = (full_end < group_end) ? full_end[7:0] : group_end[7:0];
  endfunction

  // The row registers hold what the flush would otherwise compute
  a_row_top :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid && !loaded |-> row_a == top_row)
  else $error("uci_rr: flush row %0d before the group's top row %0d", row_a, top_row);

  a_row_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid |-> end_a == last_column(row_a, t, ie, ce, group) &&
          (row_a == 8'd0 || end_b == last_column(row_a - 8'd1, t, ie, ce, group)))
  else $error("uci_rr: last columns %0d and %0d wrong for row %0d", end_a, end_b, row_a);

  a_desc_room :
  assert property (@(posedge clk) disable iff (!rst_n) desc_push |-> desc_ready)
  else $error("uci_rr: group descriptor queue overflow");

  // Every row of a group, from its top row down to row 0, is flushed once
  reg  [8:0] rows_reg;
  wire [8:0] rows_now = rows_reg + {8'd0, flush_a} + {8'd0, flush_b};

  always @(posedge clk) begin
    if (!rst_n || group_done) rows_reg <= 9'd0;
    else rows_reg <= rows_now;
  end

  a_group_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_done |-> rows_now == {1'b0, top_row} + 9'd1)
  else $error("uci_rr: group flushed %0d rows, top row %0d", rows_now, top_row);

  a_pair_needs_first :
  assert property (@(posedge clk) disable iff (!rst_n) flush_b |-> flush_a)
  else $error("uci_rr: second row flushed without the first");

  c_two_rows :
  cover property (@(posedge clk) disable iff (!rst_n) flush_b);

endmodule

module pud_uci_rr_seg_chk (
    input wire        clk,
    input wire        rst_n,
    input wire [15:0] lane_valid [0:1],
    input wire [ 3:0] lane_bank  [0:1][0:15],
    input wire        lane_half  [0:1][0:15],
    input wire [ 4:0] lane_addr  [0:1][0:15],
    input wire        st3_write,
    input wire        st3_buf,
    input wire [ 1:0] full,
    input wire        seg_finish,
    input wire        readq_ready,
    input wire        beat_push,
    input wire        beat_ready,
    input wire        runs_in,
    input wire        seg_valid,
    input wire [41:0] seg_data,
    input wire [ 3:0] nlog2,
    input wire [ 1:0] rm_type,
    input wire [ 9:0] n_mask,
    input wire [ 9:0] puncture_shift,
    input wire [ 2:0] block_log
);

  // The registered segment fields match the queue head while runs are mapped
  wire [ 3:0] head_nlog2 = seg_data[39:36];
  wire [13:0] head_e = seg_data[35:22];
  wire [14:0] head_n = 15'd1 << head_nlog2;
  wire [14:0] head_offset = head_n - {1'b0, head_e};

  a_seg_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      runs_in |-> seg_valid && nlog2 == head_nlog2 && rm_type == seg_data[21:20] &&
          n_mask == head_n[9:0] - 10'd1 && block_log == head_nlog2[2:0] - 3'd5 &&
          (seg_data[21:20] != `PUD_RM_PUNCTURE || puncture_shift == head_offset[9:0]))
  else $error("uci_rr: segment fields differ from the segment queue head");

  // Two lanes of a run meet in a bank only in the two halves of one word
  integer copy;
  integer first;
  integer second;

  always @(posedge clk) begin
    if (rst_n) begin
      for (copy = 0; copy < 2; copy = copy + 1) begin
        for (first = 0; first < 16; first = first + 1) begin
          for (second = first + 1; second < 16; second = second + 1) begin
            if (lane_valid[copy][first] && lane_valid[copy][second] &&
                lane_bank[copy][first] == lane_bank[copy][second]) begin
              a_run_word :
              assert (lane_addr[copy][first] == lane_addr[copy][second] &&
                      lane_half[copy][first] != lane_half[copy][second])
              else
                $error("uci_rr: run lanes %0d and %0d meet in segment bank %0d outside one word",
                       first, second, lane_bank[copy][first]);
            end
          end
        end
      end
    end
  end

  a_acc_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) st3_write |-> !full[st3_buf])
  else $error("uci_rr: accumulation into a buffer awaiting readout");

  a_readq_room :
  assert property (@(posedge clk) disable iff (!rst_n) seg_finish |-> readq_ready)
  else $error("uci_rr: readout queue overflow");

  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> beat_ready)
  else $error("uci_rr: readout beat queue overflow");

endmodule

module pud_uci_rr_fold_chk (
    input wire clk,
    input wire rst_n,
    input wire result_load,
    input wire result_ready
);

  a_result_room :
  assert property (@(posedge clk) disable iff (!rst_n) result_load |-> result_ready)
  else $error("uci_rr: fold result queue overflow");

endmodule
