// UCI lane classifier
//
// Replays the planned beat layout of every job from the plan records and
// decides the class of each lane ahead of the data. The beat former
// (pud_uci_beat) splits each beat into at most two groups of new REs, four
// pick stages here apply the reserved, HARQ-ACK, CSI part 1 and CSI part 2
// rules, and the lane stages (pud_uci_lanes) map REs back onto lanes and mark
// the final group of each class.
module pud_uci_class #(
    parameter LLR_LANES = 16,
    parameter LANE_DEPTH = 16,
    parameter CNT_W = $clog2(LLR_LANES + 1),
    parameter SYM_W = 17,
    parameter RE_W = 12,
    parameter TOTAL_W = 21
) (
    input wire clk,
    input wire rst_n,

    // Plan queue head
    input  wire             plan_valid,
    output wire             plan_pop,
    input  wire [SYM_W-1:0] plan_nllr,
    input  wire [ RE_W-1:0] plan_rsv_cnt,
    input  wire [ RE_W-1:0] plan_rsv_d,
    input  wire [ RE_W-1:0] plan_ack_cnt,
    input  wire [ RE_W-1:0] plan_ack_d,
    input  wire [ RE_W-1:0] plan_csi1_cnt,
    input  wire [ RE_W-1:0] plan_csi1_d,
    input  wire [ RE_W-1:0] plan_csi2_cnt,
    input  wire [ RE_W-1:0] plan_csi2_d,
    input  wire             plan_last,

    // Job queue head
    input  wire               djob_valid,
    output wire               djob_pop,
    input  wire [        5:0] djob_llr_per_re,
    input  wire               djob_part1,
    input  wire               djob_ulsch,
    input  wire               djob_ack_small,
    input  wire [TOTAL_W-1:0] djob_g_ack,
    input  wire [TOTAL_W-1:0] djob_g_csi1,
    input  wire [TOTAL_W-1:0] djob_g_csi2,
    input  wire [TOTAL_W-1:0] djob_g_ulsch,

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

    output wire busy
);

`include "pud_uci_group.vh"

  localparam L = LLR_LANES;
  localparam LEVEL_W = $clog2(LANE_DEPTH + 1);
  localparam PAY_W = F_TOTALS + 4 * TOTAL_W;
  localparam LANE_IDX_W = $clog2(L);

  // Beat former and stage 0 register
  wire             room;
  wire             beat_go;
  wire             g0_valid;
  wire [PAY_W-1:0] g0_pay;
  wire             beat_active;
  reg [LEVEL_W-1:0] inflight_reg;
  wire [LEVEL_W-1:0] lane_level;

  pud_uci_beat #(
      .LLR_LANES(LLR_LANES),
      .CNT_W    (CNT_W),
      .SYM_W    (SYM_W),
      .RE_W     (RE_W),
      .TOTAL_W  (TOTAL_W),
      .PAY_W    (PAY_W)
  ) u_beat (
      .clk            (clk),
      .rst_n          (rst_n),
      .plan_valid     (plan_valid),
      .plan_pop       (plan_pop),
      .plan_nllr      (plan_nllr),
      .plan_rsv_cnt   (plan_rsv_cnt),
      .plan_rsv_d     (plan_rsv_d),
      .plan_ack_cnt   (plan_ack_cnt),
      .plan_ack_d     (plan_ack_d),
      .plan_csi1_cnt  (plan_csi1_cnt),
      .plan_csi1_d    (plan_csi1_d),
      .plan_csi2_cnt  (plan_csi2_cnt),
      .plan_csi2_d    (plan_csi2_d),
      .plan_last      (plan_last),
      .djob_valid     (djob_valid),
      .djob_pop       (djob_pop),
      .djob_llr_per_re(djob_llr_per_re),
      .djob_part1     (djob_part1),
      .djob_ulsch     (djob_ulsch),
      .djob_ack_small (djob_ack_small),
      .djob_g_ack     (djob_g_ack),
      .djob_g_csi1    (djob_g_csi1),
      .djob_g_csi2    (djob_g_csi2),
      .djob_g_ulsch   (djob_g_ulsch),
      .room           (room),
      .beat_go        (beat_go),
      .g0_valid       (g0_valid),
      .g0_pay         (g0_pay),
      .active         (beat_active)
  );

  // Pick stages. Each rule takes two stages, its table stage (t) and then
  // the group register of the next rule (g).
  wire [N_W-1:0] g0_n = g0_pay[F_CNT-1:F_N];
  reg [GROUP-1:0] g0_all;
  integer j;
  always @* begin
    for (j = 0; j < GROUP; j = j + 1) g0_all[j] = (j < g0_n);
  end

  wire             g0_small = g0_pay[F_SMALL];
  wire [GROUP-1:0] rsv_pick;

  pud_uci_pick #(
      .GROUP(GROUP),
      .RE_W (RE_W)
  ) u_pick_rsv (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (g0_valid),
      .in_restart(g0_pay[F_RESTART]),
      .in_cnt    (g0_pay[F_PARAMS+P_RSV_CNT+:RE_W]),
      .in_step   (g0_pay[F_PARAMS+P_RSV_D+:RE_W]),
      .in_cand   (g0_small ? g0_all : {GROUP{1'b0}}),
      .out_pick  (rsv_pick)
  );

  reg             t0_valid_reg;
  reg [PAY_W-1:0] t0_pay_reg;
  reg [GROUP-1:0] t0_all_reg;

  always @(posedge clk) begin
    if (!rst_n) t0_valid_reg <= 1'b0;
    else t0_valid_reg <= g0_valid;
  end

  always @(posedge clk) begin
    if (g0_valid) begin
      t0_pay_reg <= g0_pay;
      t0_all_reg <= g0_all;
    end
  end

  reg              g1_valid_reg;
  reg  [PAY_W-1:0] g1_pay_reg;
  reg  [GROUP-1:0] g1_all_reg;
  reg  [GROUP-1:0] g1_rsv_reg;
  reg  [GROUP-1:0] g1_cand_reg;

  wire             t0_small = t0_pay_reg[F_SMALL];

  always @(posedge clk) begin
    if (!rst_n) g1_valid_reg <= 1'b0;
    else g1_valid_reg <= t0_valid_reg;
  end

  always @(posedge clk) begin
    if (t0_valid_reg) begin
      g1_pay_reg  <= t0_pay_reg;
      g1_all_reg  <= t0_all_reg;
      g1_rsv_reg  <= rsv_pick;
      g1_cand_reg <= t0_small ? rsv_pick : t0_all_reg;
    end
  end

  wire [GROUP-1:0] ack_pick;

  pud_uci_pick #(
      .GROUP(GROUP),
      .RE_W (RE_W)
  ) u_pick_ack (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (g1_valid_reg),
      .in_restart(g1_pay_reg[F_RESTART]),
      .in_cnt    (g1_pay_reg[F_PARAMS+P_ACK_CNT+:RE_W]),
      .in_step   (g1_pay_reg[F_PARAMS+P_ACK_D+:RE_W]),
      .in_cand   (g1_cand_reg),
      .out_pick  (ack_pick)
  );

  reg             t1_valid_reg;
  reg [PAY_W-1:0] t1_pay_reg;
  reg [GROUP-1:0] t1_all_reg;
  reg [GROUP-1:0] t1_rsv_reg;

  always @(posedge clk) begin
    if (!rst_n) t1_valid_reg <= 1'b0;
    else t1_valid_reg <= g1_valid_reg;
  end

  always @(posedge clk) begin
    if (g1_valid_reg) begin
      t1_pay_reg <= g1_pay_reg;
      t1_all_reg <= g1_all_reg;
      t1_rsv_reg <= g1_rsv_reg;
    end
  end

  reg             g2_valid_reg;
  reg [PAY_W-1:0] g2_pay_reg;
  reg [GROUP-1:0] g2_all_reg;
  reg [GROUP-1:0] g2_ack_reg;
  reg [GROUP-1:0] g2_cand_reg;

  always @(posedge clk) begin
    if (!rst_n) g2_valid_reg <= 1'b0;
    else g2_valid_reg <= t1_valid_reg;
  end

  always @(posedge clk) begin
    if (t1_valid_reg) begin
      g2_pay_reg  <= t1_pay_reg;
      g2_all_reg  <= t1_all_reg;
      g2_ack_reg  <= ack_pick;
      g2_cand_reg <= t1_all_reg & ~t1_rsv_reg & ~ack_pick;
    end
  end

  wire [GROUP-1:0] csi1_pick;

  pud_uci_pick #(
      .GROUP(GROUP),
      .RE_W (RE_W)
  ) u_pick_csi1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (g2_valid_reg),
      .in_restart(g2_pay_reg[F_RESTART]),
      .in_cnt    (g2_pay_reg[F_PARAMS+P_CSI1_CNT+:RE_W]),
      .in_step   (g2_pay_reg[F_PARAMS+P_CSI1_D+:RE_W]),
      .in_cand   (g2_cand_reg),
      .out_pick  (csi1_pick)
  );

  reg             t2_valid_reg;
  reg [PAY_W-1:0] t2_pay_reg;
  reg [GROUP-1:0] t2_all_reg;
  reg [GROUP-1:0] t2_ack_reg;

  always @(posedge clk) begin
    if (!rst_n) t2_valid_reg <= 1'b0;
    else t2_valid_reg <= g2_valid_reg;
  end

  always @(posedge clk) begin
    if (g2_valid_reg) begin
      t2_pay_reg <= g2_pay_reg;
      t2_all_reg <= g2_all_reg;
      t2_ack_reg <= g2_ack_reg;
    end
  end

  reg              g3_valid_reg;
  reg  [PAY_W-1:0] g3_pay_reg;
  reg  [GROUP-1:0] g3_all_reg;
  reg  [GROUP-1:0] g3_ack_reg;
  reg  [GROUP-1:0] g3_csi1_reg;
  reg  [GROUP-1:0] g3_cand_reg;

  wire             t2_small = t2_pay_reg[F_SMALL];
  wire [GROUP-1:0] t2_ack_big = t2_small ? {GROUP{1'b0}} : t2_ack_reg;

  always @(posedge clk) begin
    if (!rst_n) g3_valid_reg <= 1'b0;
    else g3_valid_reg <= t2_valid_reg;
  end

  always @(posedge clk) begin
    if (t2_valid_reg) begin
      g3_pay_reg  <= t2_pay_reg;
      g3_all_reg  <= t2_all_reg;
      g3_ack_reg  <= t2_ack_reg;
      g3_csi1_reg <= csi1_pick;
      g3_cand_reg <= t2_all_reg & ~csi1_pick & ~t2_ack_big;
    end
  end

  wire             g3_small = g3_pay_reg[F_SMALL];
  wire [GROUP-1:0] g3_ack_big = g3_small ? {GROUP{1'b0}} : g3_ack_reg;
  wire [GROUP-1:0] csi2_pick;

  pud_uci_pick #(
      .GROUP(GROUP),
      .RE_W (RE_W)
  ) u_pick_csi2 (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (g3_valid_reg),
      .in_restart(g3_pay_reg[F_RESTART]),
      .in_cnt    (g3_pay_reg[F_PARAMS+P_CSI2_CNT+:RE_W]),
      .in_step   (g3_pay_reg[F_PARAMS+P_CSI2_D+:RE_W]),
      .in_cand   (g3_cand_reg),
      .out_pick  (csi2_pick)
  );

  // Lane to RE map of the beat, formed here so the lane stage is only a select
  wire [CNT_W-1:0] g3_cnt = g3_pay_reg[F_STARTS-1:F_CNT];
  wire [L-1:0] g3_starts = g3_pay_reg[F_NEW-1:F_STARTS];
  reg [L*LANE_IDX_W-1:0] lane_select;
  reg [L-1:0] lane_carry;
  reg [L-1:0] lane_live;
  reg [IDX_W-1:0] seen;
  reg [IDX_W-1:0] first_half_seen;
  reg [IDX_W-1:0] lane_seen;
  reg [LANE_IDX_W-1:0] seen_re;
  integer map_lane;

  // Starts so far, counted in each half of the beat and then joined, which
  // halves the carry chain
  always @* begin
    seen = {IDX_W{1'b0}};
    first_half_seen = {IDX_W{1'b0}};
    for (map_lane = 0; map_lane < L; map_lane = map_lane + 1) begin
      if (map_lane == GROUP) begin
        first_half_seen = seen;
        seen = {IDX_W{1'b0}};
      end
      seen = seen + {{(IDX_W - 1) {1'b0}}, g3_starts[map_lane]};
      lane_seen = (map_lane < GROUP) ? seen : (first_half_seen + seen);
      seen_re = lane_seen[LANE_IDX_W-1:0] - 1'b1;
      lane_select[LANE_IDX_W*map_lane+:LANE_IDX_W] = seen_re;
      lane_carry[map_lane] = (lane_seen == {IDX_W{1'b0}});
      lane_live[map_lane] = (map_lane < g3_cnt);
    end
  end
  wire [  LANE_IDX_W-1:0] g3_last_re = g3_pay_reg[F_NEW+:LANE_IDX_W] - 1'b1;

  reg                     t3_valid_reg;
  reg  [       PAY_W-1:0] t3_pay_reg;
  reg  [       GROUP-1:0] t3_all_reg;
  reg  [       GROUP-1:0] t3_ack_reg;
  reg  [       GROUP-1:0] t3_csi1_reg;
  reg  [       GROUP-1:0] t3_ack_big_reg;
  reg  [L*LANE_IDX_W-1:0] t3_select_reg;
  reg  [           L-1:0] t3_carry_reg;
  reg  [           L-1:0] t3_live_reg;
  reg  [  LANE_IDX_W-1:0] t3_last_reg;

  always @(posedge clk) begin
    if (!rst_n) t3_valid_reg <= 1'b0;
    else t3_valid_reg <= g3_valid_reg;
  end

  always @(posedge clk) begin
    if (g3_valid_reg) begin
      t3_pay_reg     <= g3_pay_reg;
      t3_all_reg     <= g3_all_reg;
      t3_ack_reg     <= g3_ack_reg;
      t3_csi1_reg    <= g3_csi1_reg;
      t3_ack_big_reg <= g3_ack_big;
      t3_select_reg  <= lane_select;
      t3_carry_reg   <= lane_carry;
      t3_live_reg    <= lane_live;
      t3_last_reg    <= g3_last_re;
    end
  end

  // RE routes of the group
  wire t3_small = t3_pay_reg[F_SMALL];
  wire t3_part1 = t3_pay_reg[F_PART1];
  wire t3_ulsch = t3_pay_reg[F_ULSCH];
  wire [GROUP-1:0] re_ack = t3_ack_reg;
  wire [GROUP-1:0] re_csi1 = t3_csi1_reg;
  wire [GROUP-1:0] re_csi2 = t3_part1 ? {GROUP{1'b0}} : csi2_pick;
  wire [GROUP-1:0] re_ulsch = (t3_part1 || !t3_ulsch) ? {GROUP{1'b0}} :
      (t3_all_reg & ~t3_csi1_reg & ~csi2_pick & ~t3_ack_big_reg);
  wire [GROUP-1:0] re_zero = t3_small ? t3_ack_reg : {GROUP{1'b0}};

  wire [5*GROUP-1:0] group_routes = {re_zero, re_ulsch, re_csi2, re_csi1, re_ack};

  pud_uci_lanes #(
      .LLR_LANES (LLR_LANES),
      .LANE_DEPTH(LANE_DEPTH),
      .CNT_W     (CNT_W),
      .RE_W      (RE_W),
      .TOTAL_W   (TOTAL_W),
      .PAY_W     (PAY_W),
      .LANE_IDX_W(LANE_IDX_W)
  ) u_lanes (
      .clk             (clk),
      .rst_n           (rst_n),
      .t3_valid        (t3_valid_reg),
      .t3_pay          (t3_pay_reg),
      .group_routes    (group_routes),
      .t3_select       (t3_select_reg),
      .t3_carry        (t3_carry_reg),
      .t3_live         (t3_live_reg),
      .t3_last         (t3_last_reg),
      .m_lane_valid    (m_lane_valid),
      .m_lane_ready    (m_lane_ready),
      .m_lane_ack      (m_lane_ack),
      .m_lane_csi1     (m_lane_csi1),
      .m_lane_csi2     (m_lane_csi2),
      .m_lane_ulsch    (m_lane_ulsch),
      .m_lane_zero     (m_lane_zero),
      .m_lane_last     (m_lane_last),
      .m_lane_cnt      (m_lane_cnt),
      .m_lane_sym_first(m_lane_sym_first),
      .m_lane_job_first(m_lane_job_first),
      .m_lane_job_last (m_lane_job_last),
      .lane_made       (lane_made),
      .lane_level      (lane_level)
  );

  // Beats between the former and the lane queue
  assign room = ({1'b0, lane_level} + {1'b0, inflight_reg}) < LANE_DEPTH;

  always @(posedge clk) begin
    if (!rst_n) inflight_reg <= {LEVEL_W{1'b0}};
    else inflight_reg <= inflight_reg + beat_go - lane_made;
  end

  assign busy = beat_active || (inflight_reg != 0);

endmodule
