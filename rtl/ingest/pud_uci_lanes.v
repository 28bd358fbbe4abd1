// UCI lane stages
//
// Joins the groups of each beat, maps its REs back onto lanes and marks the
// final group of each class from the job's class totals. The lane classes
// then wait in the lane queue until the demultiplexer takes them.
module pud_uci_lanes #(
    parameter LLR_LANES = 16,
    parameter LANE_DEPTH = 16,
    parameter CNT_W = $clog2(LLR_LANES + 1),
    parameter RE_W = 12,
    parameter TOTAL_W = 21,
    parameter PAY_W = 9 + $clog2(LLR_LANES / 2 + 1) + CNT_W + LLR_LANES + $clog2(LLR_LANES + 1) +
        8 * RE_W + 4 * TOTAL_W,
    parameter LANE_IDX_W = $clog2(LLR_LANES)
) (
    input wire clk,
    input wire rst_n,

    // Group routes from the last pick stage
    input wire                            t3_valid,
    input wire [               PAY_W-1:0] t3_pay,
    input wire [   5*(LLR_LANES/2)-1:0] group_routes,
    input wire [LLR_LANES*LANE_IDX_W-1:0] t3_select,
    input wire [           LLR_LANES-1:0] t3_carry,
    input wire [           LLR_LANES-1:0] t3_live,
    input wire [          LANE_IDX_W-1:0] t3_last,

    // Lane classes, one entry per planned beat
    output wire                 m_lane_valid,
    input  wire                 m_lane_ready,
    output wire [LLR_LANES-1:0] m_lane_ack,
    output wire [LLR_LANES-1:0] m_lane_csi1,
    output wire [LLR_LANES-1:0] m_lane_csi2,
    output wire [LLR_LANES-1:0] m_lane_ulsch,
    output wire [LLR_LANES-1:0] m_lane_zero,
    output wire [          3:0] m_lane_last,
    output wire [    CNT_W-1:0] m_lane_cnt,
    output wire                 m_lane_sym_first,
    output wire                 m_lane_job_first,
    output wire                 m_lane_job_last,
    output wire                 lane_made,

    output wire [$clog2(LANE_DEPTH + 1)-1:0] lane_level
);

`include "pud_uci_group.vh"

  localparam L = LLR_LANES;

  localparam CLASS_ACK = 0;
  localparam CLASS_CSI1 = 1;
  localparam CLASS_CSI2 = 2;
  localparam CLASS_ULSCH = 3;

  // Stage 4: whole beat of RE routes
  reg g4_valid_reg;
  reg [PAY_W-1:0] g4_pay_reg;
  reg [5*L-1:0] g4_routes_reg;
  reg [5*GROUP-1:0] first_half_reg;

  wire t3_beat_end = t3_pay[F_BEAT_END];
  wire t3_split = t3_pay[F_SPLIT];

  // Routes are kept class by class, RE r of class c at bit c*L + r
  reg [5*L-1:0] beat_routes;
  integer c;
  always @* begin
    beat_routes = {5 * L{1'b0}};
    for (c = 0; c < 5; c = c + 1) begin
      if (t3_split) begin
        beat_routes[c*L+:GROUP] = first_half_reg[c*GROUP+:GROUP];
        beat_routes[c*L+GROUP+:GROUP] = group_routes[c*GROUP+:GROUP];
      end else begin
        beat_routes[c*L+:GROUP] = group_routes[c*GROUP+:GROUP];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) g4_valid_reg <= 1'b0;
    else g4_valid_reg <= t3_valid && t3_beat_end;
  end

  reg [L*LANE_IDX_W-1:0] g4_select_reg;
  reg [L-1:0] g4_carry_reg;
  reg [L-1:0] g4_live_reg;
  reg [LANE_IDX_W-1:0] g4_last_reg;

  always @(posedge clk) begin
    if (t3_valid && !t3_beat_end) first_half_reg <= group_routes;
    if (t3_valid && t3_beat_end) begin
      g4_pay_reg    <= t3_pay;
      g4_routes_reg <= beat_routes;
      g4_select_reg <= t3_select;
      g4_carry_reg  <= t3_carry;
      g4_live_reg   <= t3_live;
      g4_last_reg   <= t3_last;
    end
  end

  // Stage 5: map REs onto lanes
  wire [IDX_W-1:0] g4_new = g4_pay_reg[F_PARAMS-1:F_NEW];

  reg [4:0] carry_reg;
  reg [5*L-1:0] lane_routes;
  reg [4:0] carry_next;
  reg [L-1:0] class_routes;
  integer lane;
  integer cls;
  always @* begin
    lane_routes = {5 * L{1'b0}};
    carry_next  = carry_reg;
    for (cls = 0; cls < 5; cls = cls + 1) begin
      class_routes = g4_routes_reg[cls*L+:L];
      for (lane = 0; lane < L; lane = lane + 1) begin
        if (g4_live_reg[lane]) begin
          lane_routes[cls*L+lane] = g4_carry_reg[lane] ? carry_reg[cls] :
              class_routes[g4_select_reg[LANE_IDX_W*lane+:LANE_IDX_W]];
        end
      end
      if (g4_new != 0) carry_next[cls] = class_routes[g4_last_reg];
    end
  end

  reg             g5_valid_reg;
  reg [PAY_W-1:0] g5_pay_reg;
  reg [  5*L-1:0] g5_lanes_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      g5_valid_reg <= 1'b0;
      carry_reg    <= 5'd0;
    end else begin
      g5_valid_reg <= g4_valid_reg;
      if (g4_valid_reg) carry_reg <= carry_next;
    end
  end

  always @(posedge clk) begin
    if (g4_valid_reg) begin
      g5_pay_reg   <= g4_pay_reg;
      g5_lanes_reg <= lane_routes;
    end
  end

  // Stage 6: class counts and final groups
  reg [IDX_W-1:0] class_count[0:3];
  integer count_lane;
  integer count_class;
  always @* begin
    for (count_class = 0; count_class < 4; count_class = count_class + 1) begin
      class_count[count_class] = {IDX_W{1'b0}};
      for (count_lane = 0; count_lane < L; count_lane = count_lane + 1) begin
        class_count[count_class] = class_count[count_class] + g5_lanes_reg[count_class*L+count_lane];
      end
    end
  end

  reg     [4*TOTAL_W-1:0] remain_reg;
  reg     [4*TOTAL_W-1:0] remain_next;
  reg     [          3:0] last_flags;
  reg     [  TOTAL_W-1:0] remain_now;
  wire                    g5_job_first = g5_pay_reg[F_JOB_FIRST];
  integer                 last_class;
  always @* begin
    for (last_class = 0; last_class < 4; last_class = last_class + 1) begin
      remain_now = g5_job_first ? g5_pay_reg[F_TOTALS+last_class*TOTAL_W+:TOTAL_W] :
          remain_reg[last_class*TOTAL_W+:TOTAL_W];
      last_flags[last_class] = (class_count[last_class] != 0) &&
          (remain_now == {{(TOTAL_W - IDX_W) {1'b0}}, class_count[last_class]});
      remain_next[last_class*TOTAL_W+:TOTAL_W] =
          remain_now - {{(TOTAL_W - IDX_W) {1'b0}}, class_count[last_class]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) remain_reg <= {4 * TOTAL_W{1'b0}};
    else if (g5_valid_reg) remain_reg <= remain_next;
  end

  localparam LANE_W = 5 * L + 4 + CNT_W + 3;
  wire lane_push = g5_valid_reg;
  // Room is reserved before a beat enters the pipeline, so ready is always set.
  // verilator lint_off UNUSEDSIGNAL
  wire lane_push_ready;
  // verilator lint_on UNUSEDSIGNAL
  wire [LANE_W-1:0] lane_entry = {
    g5_pay_reg[F_JOB_LAST],
    g5_pay_reg[F_JOB_FIRST],
    g5_pay_reg[F_SYM_FIRST],
    g5_pay_reg[F_STARTS-1:F_CNT],
    last_flags,
    g5_lanes_reg
  };
  wire [LANE_W-1:0] lane_head;

  pud_fifo #(
      .WIDTH(LANE_W),
      .DEPTH(LANE_DEPTH)
  ) u_lane_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(lane_push),
      .s_ready(lane_push_ready),
      .s_data (lane_entry),
      .m_valid(m_lane_valid),
      .m_ready(m_lane_ready),
      .m_data (lane_head),
      .level  (lane_level)
  );

  assign m_lane_ack = lane_head[CLASS_ACK*L+:L];
  assign m_lane_csi1 = lane_head[CLASS_CSI1*L+:L];
  assign m_lane_csi2 = lane_head[CLASS_CSI2*L+:L];
  assign m_lane_ulsch = lane_head[CLASS_ULSCH*L+:L];
  assign m_lane_zero = lane_head[4*L+:L];
  assign m_lane_last = lane_head[5*L+:4];
  assign m_lane_cnt = lane_head[5*L+4+:CNT_W];
  assign m_lane_sym_first = lane_head[5*L+4+CNT_W];
  assign m_lane_job_first = lane_head[5*L+5+CNT_W];
  assign m_lane_job_last = lane_head[5*L+6+CNT_W];
  assign lane_made = lane_push;

endmodule
