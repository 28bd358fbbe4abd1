// Demultiplexer rules: credits, pairing and LLR conservation
module pud_uci_demux_chk #(
    parameter LLR_LANES = 16,
    parameter CLASS_DEPTH = 8,
    parameter CNT_W = $clog2(LLR_LANES + 1)
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 s_beat_valid,
    input wire [CNT_W-1:0]     s_beat_cnt,
    input wire                 beat_ready,
    input wire                 lane_pop,
    input wire [CNT_W-1:0]     beat_head_cnt,
    input wire [2:0]           beat_head_flags,
    input wire [CNT_W-1:0]     lane_cnt,
    input wire [2:0]           lane_flags,
    input wire                 p_valid,
    input wire [LLR_LANES-1:0] p_ack,
    input wire [LLR_LANES-1:0] p_csi1,
    input wire [LLR_LANES-1:0] p_csi2,
    input wire [LLR_LANES-1:0] p_ulsch,
    input wire [LLR_LANES-1:0] p_zero,
    input wire [LLR_LANES*8-1:0] p_data,
    input wire [LLR_LANES-1:0] p_scr,
    input wire [4*(LLR_LANES*9+CNT_W)-1:0] groups,
    input wire [3:0]           push,
    input wire [3:0]           push_ready,
    input wire [3:0]           out_valid,
    input wire [3:0]           out_ready,
    input wire [4*CNT_W-1:0]   out_cnt,
    input wire                 idle
);

  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) s_beat_valid |-> beat_ready)
  else $error("pud_uci_demux: beat queue overflow");

  a_class_room :
  assert property (@(posedge clk) disable iff (!rst_n) (push & ~push_ready) == 4'd0)
  else $error("pud_uci_demux: class queue overflow");

  a_pair_layout :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_pop |-> (beat_head_cnt == lane_cnt && beat_head_flags == lane_flags))
  else $error("pud_uci_demux: beat and lane classes disagree on the layout");

  // Every lane has at most one real destination, and erasures only ride on HARQ-ACK lanes
  logic [LLR_LANES-1:0] lane_multi;
  logic [LLR_LANES-1:0] lane_bad_zero;
  always_comb begin
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      lane_multi[lane] = (p_ack[lane] + p_csi1[lane] + (p_csi2[lane] && !p_zero[lane]) +
                          (p_ulsch[lane] && !p_zero[lane])) > 1;
      lane_bad_zero[lane] = p_zero[lane] && !p_ack[lane];
    end
  end

  a_lane_one_class :
  assert property (@(posedge clk) disable iff (!rst_n) p_valid |-> lane_multi == '0)
  else $error("pud_uci_demux: LLR routed to two classes");

  a_lane_erasure :
  assert property (@(posedge clk) disable iff (!rst_n) p_valid |-> lane_bad_zero == '0)
  else $error("pud_uci_demux: erasure without a HARQ-ACK lane");

  // Every class group holds exactly its lanes' values in lane order, erasures as 0
  localparam GROUP_BITS = LLR_LANES * 9 + CNT_W;
  logic [4*GROUP_BITS-1:0] expected_groups;
  always_comb begin
    logic [LLR_LANES-1:0] mask;
    int slot;
    expected_groups = '0;
    for (int q = 0; q < 4; q++) begin
      mask = (q == 0) ? p_ack : (q == 1) ? p_csi1 : (q == 2) ? p_csi2 : p_ulsch;
      slot = 0;
      for (int lane = 0; lane < LLR_LANES; lane++) begin
        if (mask[lane]) begin
          expected_groups[q*GROUP_BITS+8*slot+:8] =
              (q >= 2 && p_zero[lane]) ? 8'd0 : p_data[8*lane+:8];
          expected_groups[q*GROUP_BITS+LLR_LANES*8+slot] = (q == 3) ? 1'b0 : p_scr[lane];
          slot++;
        end
      end
      expected_groups[q*GROUP_BITS+LLR_LANES*9+:CNT_W] = CNT_W'(slot);
    end
  end

  for (genvar q = 0; q < 4; q++) begin : g_group
    a_group_values :
    assert property (@(posedge clk) disable iff (!rst_n)
        push[q] |-> groups[q*GROUP_BITS+:GROUP_BITS] == expected_groups[q*GROUP_BITS+:GROUP_BITS])
    else $error("pud_uci_demux: class %0d group does not hold its lanes", q);
  end

  // LLR accounting, checked whenever the unit is idle
  longint llrs_in;
  longint llrs_out;
  longint llrs_erased;
  longint llrs_dropped;

  always @(posedge clk) begin
    if (!rst_n) begin
      llrs_in      <= 0;
      llrs_out     <= 0;
      llrs_erased  <= 0;
      llrs_dropped <= 0;
    end else begin
      longint add_out;
      longint add_erased;
      longint add_dropped;
      add_out = 0;
      add_erased = 0;
      add_dropped = 0;
      for (int q = 0; q < 4; q++) begin
        if (out_valid[q] && out_ready[q]) add_out += out_cnt[q*CNT_W+:CNT_W];
      end
      if (p_valid) begin
        for (int lane = 0; lane < LLR_LANES; lane++) begin
          if (p_zero[lane] && (p_csi2[lane] || p_ulsch[lane])) add_erased++;
          if (!p_ack[lane] && !p_csi1[lane] && !p_csi2[lane] && !p_ulsch[lane]) add_dropped++;
        end
      end
      if (s_beat_valid) llrs_in <= llrs_in + s_beat_cnt;
      llrs_out <= llrs_out + add_out;
      llrs_erased <= llrs_erased + add_erased;
      llrs_dropped <= llrs_dropped + add_dropped;
    end
  end

  // Lanes past the count have no class, so they show up as dropped
  longint lanes_in;
  always @(posedge clk) begin
    if (!rst_n) lanes_in <= 0;
    else if (s_beat_valid) lanes_in <= lanes_in + LLR_LANES;
  end

  a_conserve :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> (lanes_in == llrs_out - llrs_erased + llrs_dropped))
  else $error("pud_uci_demux: LLRs lost or duplicated (in %0d lanes, out %0d, erased %0d, dropped %0d)",
              lanes_in, llrs_out, llrs_erased, llrs_dropped);

  c_all_classes :
  cover property (@(posedge clk) disable iff (!rst_n) push == 4'hF);

endmodule

// Beat pacing of the demultiplexer against the lane entries made
module pud_uci_pace_chk #(
    parameter ALLOW_W = 5,
    parameter ALLOW_MAX = 17
) (
    input wire               clk,
    input wire               rst_n,
    input wire [ALLOW_W-1:0] allow,
    input wire               credit_take,
    input wire               lane_made
);

  a_take_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) credit_take |-> allow != 0)
  else $error("pud_uci_demux: beat committed ahead of its pacing allowance");

  a_allow_bound :
  assert property (@(posedge clk) disable iff (!rst_n) allow <= ALLOW_MAX)
  else $error("pud_uci_demux: pacing allowance above LANE_DEPTH + BEAT_LEAD");

  c_paced :
  cover property (@(posedge clk) disable iff (!rst_n) allow == 0 && lane_made);

endmodule
