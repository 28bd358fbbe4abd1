// UCI beat former
//
// Replays the planned beat layout of every job from the plan records and
// splits each beat into at most two groups of new REs. Each group leaves in
// the stage 0 register with its plan parameters and the job's class totals.
module pud_uci_beat #(
    parameter LLR_LANES = 16,
    parameter CNT_W = $clog2(LLR_LANES + 1),
    parameter SYM_W = 17,
    parameter RE_W = 12,
    parameter TOTAL_W = 21,
    parameter PAY_W = 9 + $clog2(LLR_LANES / 2 + 1) + CNT_W + LLR_LANES + $clog2(LLR_LANES + 1) +
        8 * RE_W + 4 * TOTAL_W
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

    // Groups, one a cycle
    input  wire             room,
    output wire             beat_go,
    output wire             g0_valid,
    output wire [PAY_W-1:0] g0_pay,
    output wire             active
);

`include "pud_uci_group.vh"

  localparam L = LLR_LANES;
  localparam MM_W = 64;
  localparam [SYM_W-1:0] LANES_LLR = L;
  localparam [5:0] LANES_SIX = L;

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

  assign beat_go = rst_n && job_active_reg && !split_reg && room && (!at_sym_start || plan_valid);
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
    if (beat_go) offset_reg <= offset_next;

    // These load in every cycle of a job, not only on a beat, so the late
    // room and reset stay off their wide enables. The symbol fields change
    // only at a symbol start, which waits for the beat, and they are read
    // only inside the symbol. The split payload is read only after a split.
    if (job_active_reg) begin
      sym_last_reg  <= beat_sym_last;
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

  // The payload loads in every cycle of a job for the same reason, and it is
  // read only while g0_valid_reg is set.
  always @(posedge clk) begin
    if (split_reg) g0_pay_reg <= split_pay_reg;
    else if (job_active_reg) g0_pay_reg <= beat_pay;
  end

  assign g0_valid = g0_valid_reg;
  assign g0_pay = g0_pay_reg;
  assign active = job_active_reg || split_reg;

endmodule
