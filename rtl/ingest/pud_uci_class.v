// UCI lane classifier
//
// Replays the planned beat layout of every job from the plan records and
// decides the class of each lane ahead of the data. A beat former splits each
// beat into at most two groups of new REs, four pick stages apply the
// reserved, HARQ-ACK, CSI part 1 and CSI part 2 rules, and the last stages map
// REs back onto lanes and mark the final group of each class.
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

  localparam L = LLR_LANES;
  localparam GROUP = LLR_LANES / 2;
  localparam N_W = $clog2(GROUP + 1);
  localparam IDX_W = $clog2(L + 1);
  localparam LEVEL_W = $clog2(LANE_DEPTH + 1);
  localparam MM_W = 64;
  localparam [SYM_W-1:0] LANES_LLR = L;
  localparam [5:0] LANES_SIX = L;

  localparam CLASS_ACK = 0;
  localparam CLASS_CSI1 = 1;
  localparam CLASS_CSI2 = 2;
  localparam CLASS_ULSCH = 3;

  // Group payload fields
  localparam F_RESTART = 0;
  localparam F_BEAT_END = 1;
  localparam F_SPLIT = 2;
  localparam F_SYM_FIRST = 3;
  localparam F_JOB_FIRST = 4;
  localparam F_JOB_LAST = 5;
  localparam F_SMALL = 6;
  localparam F_PART1 = 7;
  localparam F_ULSCH = 8;
  localparam F_N = 9;
  localparam F_CNT = F_N + N_W;
  localparam F_STARTS = F_CNT + CNT_W;
  localparam F_NEW = F_STARTS + L;
  localparam F_PARAMS = F_NEW + IDX_W;
  localparam F_TOTALS = F_PARAMS + 8 * RE_W;
  localparam PAY_W = F_TOTALS + 4 * TOTAL_W;

  localparam P_RSV_CNT = 0;
  localparam P_RSV_D = RE_W;
  localparam P_ACK_CNT = 2 * RE_W;
  localparam P_ACK_D = 3 * RE_W;
  localparam P_CSI1_CNT = 4 * RE_W;
  localparam P_CSI1_D = 5 * RE_W;
  localparam P_CSI2_CNT = 6 * RE_W;
  localparam P_CSI2_D = 7 * RE_W;

  // Multiples of P below MM_W, one bit per offset
  function [MM_W-1:0] grid;
    input integer step;
    integer x;
    begin
      grid = {MM_W{1'b0}};
      for (x = 0; x < MM_W; x = x + step) grid[x] = 1'b1;
    end
  endfunction

  localparam [MM_W-1:0] GRID_1 = grid(1);
  localparam [MM_W-1:0] GRID_2 = grid(2);
  localparam [MM_W-1:0] GRID_3 = grid(3);
  localparam [MM_W-1:0] GRID_4 = grid(4);
  localparam [MM_W-1:0] GRID_6 = grid(6);
  localparam [MM_W-1:0] GRID_8 = grid(8);
  localparam [MM_W-1:0] GRID_12 = grid(12);
  localparam [MM_W-1:0] GRID_16 = grid(16);
  localparam [MM_W-1:0] GRID_18 = grid(18);
  localparam [MM_W-1:0] GRID_24 = grid(24);
  localparam [MM_W-1:0] GRID_32 = grid(32);

  // Only the products of Qm and NL occur, so the grid is a table of constants
  function [MM_W-1:0] multiples;
    input [5:0] per_re;
    begin
      case (per_re)
        6'd1: multiples = GRID_1;
        6'd2: multiples = GRID_2;
        6'd3: multiples = GRID_3;
        6'd4: multiples = GRID_4;
        6'd6: multiples = GRID_6;
        6'd8: multiples = GRID_8;
        6'd12: multiples = GRID_12;
        6'd16: multiples = GRID_16;
        6'd18: multiples = GRID_18;
        6'd24: multiples = GRID_24;
        6'd32: multiples = GRID_32;
        default: multiples = GRID_1;
      endcase
    end
  endfunction

  // Job state
  reg job_active_reg;
  reg job_first_reg;
  reg [5:0] per_re_reg;
  reg [MM_W-1:0] mm_reg;
  reg small_reg;
  reg part1_reg;
  reg ulsch_reg;
  reg [4*TOTAL_W-1:0] totals_reg;

  // Symbol state
  reg [SYM_W-1:0] sym_left_reg;
  reg sym_last_reg;
  reg [5:0] offset_reg;
  reg [8*RE_W-1:0] params_reg;

  // Second group of a split beat
  reg split_reg;
  reg [PAY_W-1:0] split_pay_reg;

  reg [LEVEL_W-1:0] inflight_reg;
  wire [LEVEL_W-1:0] lane_level;

  // Beat former
  wire at_sym_start = (sym_left_reg == {SYM_W{1'b0}});
  wire [SYM_W-1:0] beat_left = at_sym_start ? plan_nllr : sym_left_reg;
  wire beat_sym_end = (beat_left <= LANES_LLR);
  wire [SYM_W-1:0] beat_take = beat_sym_end ? beat_left : LANES_LLR;
  wire [CNT_W-1:0] beat_cnt = beat_take[CNT_W-1:0];
  wire beat_sym_last = at_sym_start ? plan_last : sym_last_reg;
  wire [5:0] beat_offset = at_sym_start ? 6'd0 : offset_reg;
  wire [     8*RE_W-1:0] beat_params = at_sym_start ?
      {plan_csi2_d, plan_csi2_cnt, plan_csi1_d, plan_csi1_cnt,
       plan_ack_d, plan_ack_cnt, plan_rsv_d, plan_rsv_cnt} : params_reg;

  wire room = ({1'b0, lane_level} + {1'b0, inflight_reg}) < LANE_DEPTH;
  wire beat_go = rst_n && job_active_reg && !split_reg && room && (!at_sym_start || plan_valid);
  wire job_go = rst_n && !job_active_reg && djob_valid;

  // The RE offset carried into the next beat matters only after a full beat,
  // so it is worked out from the full-beat grid, which keeps the plan queue
  // read off this path.
  reg [L-1:0] grid_starts;
  reg [L-1:0] starts;
  reg [IDX_W-1:0] new_count;
  reg [IDX_W-1:0] last_start;
  reg any_start;
  reg [5:0] tail;
  reg [5:0] offset_next;
  integer k;
  always @* begin
    new_count  = {IDX_W{1'b0}};
    last_start = {IDX_W{1'b0}};
    any_start  = 1'b0;
    for (k = 0; k < L; k = k + 1) begin
      grid_starts[k] = mm_reg[beat_offset+k[5:0]];
      starts[k] = (k < beat_cnt) && grid_starts[k];
      new_count = new_count + {{(IDX_W - 1) {1'b0}}, starts[k]};
      if (grid_starts[k]) begin
        any_start  = 1'b1;
        last_start = k[IDX_W-1:0];
      end
    end
    tail = LANES_SIX - {{(6 - IDX_W) {1'b0}}, last_start};
    if (!any_start) offset_next = beat_offset + LANES_SIX;
    else if (tail == per_re_reg) offset_next = 6'd0;
    else offset_next = tail;
  end

  wire split = (new_count > GROUP);
  localparam [N_W-1:0] GROUP_N = GROUP[N_W-1:0];
  wire [  N_W-1:0] split_rest = new_count[N_W-1:0] - GROUP_N;
  wire [  N_W-1:0] first_n = split ? GROUP_N : new_count[N_W-1:0];

  wire [PAY_W-1:0] beat_pay;
  assign beat_pay[F_RESTART] = at_sym_start;
  assign beat_pay[F_BEAT_END] = !split;
  assign beat_pay[F_SPLIT] = 1'b0;
  assign beat_pay[F_SYM_FIRST] = at_sym_start;
  assign beat_pay[F_JOB_FIRST] = job_first_reg;
  assign beat_pay[F_JOB_LAST] = beat_sym_end && beat_sym_last;
  assign beat_pay[F_SMALL] = small_reg;
  assign beat_pay[F_PART1] = part1_reg;
  assign beat_pay[F_ULSCH] = ulsch_reg;
  assign beat_pay[F_CNT-1:F_N] = first_n;
  assign beat_pay[F_STARTS-1:F_CNT] = beat_cnt;
  assign beat_pay[F_NEW-1:F_STARTS] = starts;
  assign beat_pay[F_PARAMS-1:F_NEW] = new_count;
  assign beat_pay[F_TOTALS-1:F_PARAMS] = beat_params;
  assign beat_pay[PAY_W-1:F_TOTALS] = totals_reg;

  // The second group continues the same symbol and ends the beat
  reg [PAY_W-1:0] split_pay_next;
  always @* begin
    split_pay_next = beat_pay;
    split_pay_next[F_RESTART] = 1'b0;
    split_pay_next[F_BEAT_END] = 1'b1;
    split_pay_next[F_SPLIT] = 1'b1;
    split_pay_next[F_CNT-1:F_N] = split_rest;
  end

  assign plan_pop = beat_go && at_sym_start;
  assign djob_pop = job_go;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_active_reg <= 1'b0;
      job_first_reg  <= 1'b0;
      sym_left_reg   <= {SYM_W{1'b0}};
      split_reg      <= 1'b0;
    end else begin
      if (job_go) begin
        job_active_reg <= 1'b1;
        job_first_reg  <= 1'b1;
      end else if (beat_go) begin
        job_first_reg <= 1'b0;
        if (beat_sym_end && beat_sym_last) job_active_reg <= 1'b0;
      end

      if (beat_go) sym_left_reg <= beat_left - beat_take;
      split_reg <= beat_go && split;
    end
  end

  always @(posedge clk) begin
    if (job_go) begin
      per_re_reg <= djob_llr_per_re;
      mm_reg     <= multiples(djob_llr_per_re);
      small_reg  <= djob_ack_small;
      part1_reg  <= djob_part1;
      ulsch_reg  <= djob_ulsch;
      totals_reg <= {djob_g_ulsch, djob_g_csi2, djob_g_csi1, djob_g_ack};
    end
    if (beat_go) begin
      sym_last_reg  <= beat_sym_last;
      offset_reg    <= offset_next;
      params_reg    <= beat_params;
      split_pay_reg <= split_pay_next;
    end
  end

  // Stage 0 register: one group
  reg             g0_valid_reg;
  reg [PAY_W-1:0] g0_pay_reg;

  always @(posedge clk) begin
    if (!rst_n) g0_valid_reg <= 1'b0;
    else g0_valid_reg <= beat_go || split_reg;
  end

  always @(posedge clk) begin
    if (split_reg) g0_pay_reg <= split_pay_reg;
    else if (beat_go) g0_pay_reg <= beat_pay;
  end

  // Pick stages. Each rule takes two stages, its table stage (t) and then
  // the group register of the next rule (g).
  wire [N_W-1:0] g0_n = g0_pay_reg[F_CNT-1:F_N];
  reg [GROUP-1:0] g0_all;
  integer j;
  always @* begin
    for (j = 0; j < GROUP; j = j + 1) g0_all[j] = (j < g0_n);
  end

  wire             g0_small = g0_pay_reg[F_SMALL];
  wire [GROUP-1:0] rsv_pick;

  pud_uci_pick #(
      .GROUP(GROUP),
      .RE_W (RE_W)
  ) u_pick_rsv (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (g0_valid_reg),
      .in_restart(g0_pay_reg[F_RESTART]),
      .in_cnt    (g0_pay_reg[F_PARAMS+P_RSV_CNT+:RE_W]),
      .in_step   (g0_pay_reg[F_PARAMS+P_RSV_D+:RE_W]),
      .in_cand   (g0_small ? g0_all : {GROUP{1'b0}}),
      .out_pick  (rsv_pick)
  );

  reg             t0_valid_reg;
  reg [PAY_W-1:0] t0_pay_reg;
  reg [GROUP-1:0] t0_all_reg;

  always @(posedge clk) begin
    if (!rst_n) t0_valid_reg <= 1'b0;
    else t0_valid_reg <= g0_valid_reg;
  end

  always @(posedge clk) begin
    if (g0_valid_reg) begin
      t0_pay_reg <= g0_pay_reg;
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
  localparam LANE_IDX_W = $clog2(L);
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

  // Stage 4: whole beat of RE routes
  reg g4_valid_reg;
  reg [PAY_W-1:0] g4_pay_reg;
  reg [5*L-1:0] g4_routes_reg;
  reg [5*GROUP-1:0] first_half_reg;

  wire [5*GROUP-1:0] group_routes = {re_zero, re_ulsch, re_csi2, re_csi1, re_ack};
  wire t3_beat_end = t3_pay_reg[F_BEAT_END];
  wire t3_split = t3_pay_reg[F_SPLIT];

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
    else g4_valid_reg <= t3_valid_reg && t3_beat_end;
  end

  reg [L*LANE_IDX_W-1:0] g4_select_reg;
  reg [L-1:0] g4_carry_reg;
  reg [L-1:0] g4_live_reg;
  reg [LANE_IDX_W-1:0] g4_last_reg;

  always @(posedge clk) begin
    if (t3_valid_reg && !t3_beat_end) first_half_reg <= group_routes;
    if (t3_valid_reg && t3_beat_end) begin
      g4_pay_reg    <= t3_pay_reg;
      g4_routes_reg <= beat_routes;
      g4_select_reg <= t3_select_reg;
      g4_carry_reg  <= t3_carry_reg;
      g4_live_reg   <= t3_live_reg;
      g4_last_reg   <= t3_last_reg;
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

  // Beats between the former and the lane queue
  wire beat_start = beat_go;
  always @(posedge clk) begin
    if (!rst_n) inflight_reg <= {LEVEL_W{1'b0}};
    else inflight_reg <= inflight_reg + beat_start - lane_push;
  end

  assign busy = job_active_reg || split_reg || (inflight_reg != 0);

endmodule
