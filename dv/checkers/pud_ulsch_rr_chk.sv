// UL-SCH rate recovery invariants
`include "pud_defs.vh"

module pud_ulsch_rr_chk #(
    parameter LLR_LANES = 16,
    parameter CNT_W = 5
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            s_job_valid,
    input wire                            s_job_ready,
    input wire [         `PUD_LJOB_W-1:0] s_job_data,
    input wire                            s_llr_valid,
    input wire                            s_llr_ready,
    input wire [LLR_LANES*`PUD_LLR_W-1:0] s_llr_data,
    input wire [               CNT_W-1:0] s_llr_cnt,
    input wire                            s_llr_last,
    input wire                            m_cbl_valid,
    input wire                            m_cbl_ready,
    input wire                            m_cbl_touched,
    input wire [         `PUD_LINE_W-1:0] m_cbl_data,
    input wire                            idle,

    // Intake
    input wire             group_valid,
    input wire             group_ready,
    input wire             fire,
    input wire             end_block,
    input wire             last_block,
    input wire             straddle,
    input wire [      2:0] half_full,
    input wire [      1:0] cur_half,
    input wire [      1:0] next_half,
    input wire [      1:0] drain_half,
    input wire [      2:0] drain_select,
    input wire [      3:0] rotate,
    input wire [      7:0] offset,
    input wire [CNT_W-1:0] lane_offset,
    input wire [CNT_W-1:0] group_count,

    // Drain
    input wire                  op_valid,
    input wire                  op_buffer,
    input wire [`PUD_NCB_W-1:0] op_start,
    input wire [           4:0] op_count,
    input wire [`PUD_NCB_W-1:0] nf_len,
    input wire                  second,

    // Update pipeline and readout
    input wire       read_issue,
    input wire       read_buffer,
    input wire       read_pending,
    input wire [2:0] out_level,
    input wire       forward_even_now,
    input wire       forward_even_last,
    input wire       forward_odd_now,
    input wire       forward_odd_last,
    input wire       capture_valid,
    input wire       match_even_now,
    input wire       match_odd_now
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Nothing is taken or offered in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_job_ready && !s_llr_ready && !m_cbl_valid)
  else $error("pud_ulsch_rr: handshake in reset");

  // Offers on the inputs are held until taken
  a_job_held :
  assert property (s_job_valid && !s_job_ready |=> s_job_valid && $stable(s_job_data))
  else $error("pud_ulsch_rr: job record withdrawn or changed");

  a_llr_held :
  assert property (s_llr_valid && !s_llr_ready |=> s_llr_valid && $stable(
      {s_llr_data, s_llr_cnt, s_llr_last}
  ))
  else $error("pud_ulsch_rr: LLR group withdrawn or changed");

  // Input groups
  a_cnt_range :
  assert property (s_llr_valid |-> s_llr_cnt != 0 && s_llr_cnt <= LLR_LANES)
  else $error("pud_ulsch_rr: LLR group count out of range");

  // The last flag of each group, checked when the intake finishes the group
  logic last_queue[$];
  always @(posedge clk) begin
    if (!rst_n) begin
      last_queue.delete();
    end else begin
      if (group_valid && group_ready) begin
        a_last_at_count :
        assert (last_queue.size() > 0 && last_queue[0] == (end_block && last_block))
        else $error("pud_ulsch_rr: last flag disagrees with the job's LLR count");
        if (last_queue.size() > 0) void'(last_queue.pop_front());
      end
      if (s_llr_valid && s_llr_ready) last_queue.push_back(s_llr_last);
    end
  end

  // Transposition halves
  a_write_free_half :
  assert property (fire |-> !half_full[cur_half] && (!straddle || !half_full[next_half]))
  else $error("pud_ulsch_rr: write into a full half");

  a_rotate_in_step :
  assert property (rotate == offset[3:0] - lane_offset[3:0])
  else $error("pud_ulsch_rr: rotation out of step with the offsets");

  // The intake compares counts against register sums on this premise
  a_group_past_offset :
  assert property (fire |-> group_count > lane_offset)
  else $error("pud_ulsch_rr: group count at or below the lane offset");

  a_drain_select :
  assert property (drain_half < 3 && drain_select == 3'b001 << drain_half)
  else $error("pud_ulsch_rr: drain half select out of step");

  // Runs stay inside the non-filler buffer
  a_run_inside :
  assert property (op_valid |-> op_count != 0 && op_count <= 16 &&
                   ({1'b0, op_start} + op_count) <= {1'b0, nf_len})
  else $error("pud_ulsch_rr: run crosses NF_LEN");

  // The readout and the update never share a buffer
  a_buffer_owner :
  assert property (op_valid && read_issue |-> op_buffer != read_buffer)
  else $error("pud_ulsch_rr: readout and update on one buffer");

  a_out_room :
  assert property (read_pending |-> out_level < 4)
  else $error("pud_ulsch_rr: output queue overrun");

  // Values of -128 mark the lanes past NF_LEN, so they only form a run at
  // the top of a line, and an untouched line holds nothing else but zeros
  function automatic bit end_run(input logic [`PUD_LINE_W-1:0] data, input bit untouched);
    bit seen = 0;
    for (int lane = 0; lane < `PUD_LINE_LLRS; lane++) begin
      if (data[lane*8+:8] == 8'h80) seen = 1;
      else if (seen || (untouched && data[lane*8+:8] != 8'h00)) return 0;
    end
    return 1;
  endfunction

  a_untouched_zero :
  assert property (m_cbl_valid && !m_cbl_touched |-> end_run(m_cbl_data, 1'b1))
  else $error("pud_ulsch_rr: untouched line with data");

  a_end_run :
  assert property (m_cbl_valid && m_cbl_touched |-> end_run(m_cbl_data, 1'b0))
  else $error("pud_ulsch_rr: -128 below the block end");

  a_idle_empty :
  assert property (idle |-> !m_cbl_valid)
  else $error("pud_ulsch_rr: idle with a line waiting");

  // Matches made a stage early agree with the pipeline they forward from
  a_forward_early :
  assert property (capture_valid |-> forward_even_now == match_even_now &&
                   forward_odd_now == match_odd_now)
  else $error("pud_ulsch_rr: early forwarding match disagrees with the add stage");

  c_split_run :
  cover property (op_valid && second);
  c_straddle :
  cover property (fire && straddle);
  c_straddle_end :
  cover property (fire && straddle && end_block);
  c_forward_now :
  cover property (forward_even_now || forward_odd_now);
  c_forward_last :
  cover property (forward_even_last || forward_odd_last);
  c_out_stall :
  cover property (m_cbl_valid && !m_cbl_ready);

endmodule

bind pud_ulsch_rr pud_ulsch_rr_chk #(
    .LLR_LANES(LLR_LANES),
    .CNT_W    (CNT_W)
) u_ulsch_rr_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_job_valid      (s_job_valid),
    .s_job_ready      (s_job_ready),
    .s_job_data       (s_job_data),
    .s_llr_valid      (s_llr_valid),
    .s_llr_ready      (s_llr_ready),
    .s_llr_data       (s_llr_data),
    .s_llr_cnt        (s_llr_cnt),
    .s_llr_last       (s_llr_last),
    .m_cbl_valid      (m_cbl_valid),
    .m_cbl_ready      (m_cbl_ready),
    .m_cbl_touched    (m_cbl_touched),
    .m_cbl_data       (m_cbl_data),
    .idle             (idle),
    .group_valid      (group_valid),
    .group_ready      (group_ready),
    .fire             (u_tbuf.fire),
    .end_block        (u_tbuf.end_block),
    .last_block       (u_tbuf.last_block),
    .straddle         (u_tbuf.straddle),
    .half_full        (u_tbuf.full_reg),
    .cur_half         (u_tbuf.cur_half_reg),
    .next_half        (u_tbuf.next_half),
    .drain_half       (u_drain.half_reg),
    .drain_select     (u_drain.half_select_reg),
    .rotate           (u_tbuf.rotate_reg),
    .offset           (u_tbuf.offset_reg),
    .lane_offset      (u_tbuf.lane_offset_reg),
    .group_count      (u_tbuf.s_llr_cnt),
    .op_valid         (op_valid),
    .op_buffer        (op_buffer),
    .op_start         (op_start),
    .op_count         (op_count),
    .nf_len           (u_drain.nf_len_reg),
    .second           (u_drain.second_reg),
    .read_issue       (u_cbuf.read_issue),
    .read_buffer      (u_cbuf.read_buffer_reg),
    .read_pending     (u_cbuf.read_pending_reg),
    .out_level        (u_cbuf.out_level),
    .forward_even_now (u_cbuf.forward_even_now),
    .forward_even_last(u_cbuf.forward_even_last),
    .forward_odd_now  (u_cbuf.forward_odd_now),
    .forward_odd_last (u_cbuf.forward_odd_last),
    .capture_valid    (u_cbuf.d2_valid_reg),
    .match_even_now   (u_cbuf.write_even_en && u_cbuf.d3_buffer_reg == u_cbuf.d2_buffer_reg &&
                       u_cbuf.d3_line_even_reg == u_cbuf.d2_line_even_reg),
    .match_odd_now    (u_cbuf.write_odd_en && u_cbuf.d3_buffer_reg == u_cbuf.d2_buffer_reg &&
                       u_cbuf.d3_line_odd_reg == u_cbuf.d2_line_odd_reg)
);

bind pud_ulsch_rr pud_stream_chk #(
    .WIDTH(`PUD_LINE_W + 2),
    .NAME ("pud_ulsch_rr m_cbl")
) u_cbl_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(m_cbl_valid),
    .ready(m_cbl_ready),
    .data ({m_cbl_data, m_cbl_touched, m_cbl_last})
);
