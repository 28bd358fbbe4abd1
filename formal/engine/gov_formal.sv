// Proof harness of the governor: cap and backstop time against the interface chapter's formulas
`include "pud_defs.vh"

module gov_formal (
    input wire                   clk,
    input wire                   in_rst_n,
    input wire                   in_load_start,
    input wire [`PUD_ECMD_W-1:0] in_cmd,
    input wire                   in_cmd_accept,
    input wire [`PUD_ECMD_W-1:0] in_cmd_in,
    input wire                   in_decide,
    input wire                   in_stop,
    input wire [           31:0] in_time_now
);

  // Figures of the interface chapter, typed in here and not taken from the
  // design's defines
  localparam T_LOAD = 160;
`ifdef PUD_SMALL
  localparam ENGINES = 1;
  localparam T_TAIL = 200;
`else
  localparam ENGINES = 2;
  localparam T_TAIL = 320;
`endif
`ifdef GOV_EARLY
  // One cycle early on purpose: this run must find a counterexample
  localparam CAP_READY = 10;
  localparam BACKSTOP_READY = 4;
`else
  localparam CAP_READY = 11;
  localparam BACKSTOP_READY = 5;
`endif

  wire [5:0] cap;
  wire capped;
  wire [31:0] stamp;
  wire [31:0] backstop_time;

`ifdef GOV_HOLD
  // Results hold once the steps are done
  // One cycle from any state: with the steps done and no load or reset, no
  // result and no step count moves. The command holds as in the engine.
  wire rst_n = in_rst_n;
  wire load_start = in_load_start;
  wire [`PUD_ECMD_W-1:0] cmd_reg = in_cmd;
  reg past_valid_reg = 1'b0;
  reg done_reg;
  reg [5:0] cap_last_reg;
  reg capped_last_reg;
  reg [31:0] stamp_last_reg;
  reg [31:0] backstop_last_reg;
  reg [`PUD_ECMD_W-1:0] cmd_last_reg;

  always @(posedge clk) begin
    past_valid_reg    <= 1'b1;
    done_reg          <= rst_n && !load_start && !u_gov.load_first_reg && u_gov.step_reg == 4'd12;
    cap_last_reg      <= cap;
    capped_last_reg   <= capped;
    stamp_last_reg    <= stamp;
    backstop_last_reg <= backstop_time;
    cmd_last_reg      <= in_cmd;
  end

  always @(*) begin
    if (past_valid_reg && done_reg) begin
      assume (in_cmd == cmd_last_reg);
      assert (u_gov.step_reg == 4'd12 && !u_gov.load_first_reg);
      assert (cap == cap_last_reg && capped == capped_last_reg);
      assert (stamp == stamp_last_reg && backstop_time == backstop_last_reg);
    end
  end
`else
  // One load from any state
  // The run starts in a state that no one has chosen, so it stands for every
  // history before the load, a reset or a load part way through the steps
  // of a block included. The load starts in the first cycle, the stamp cycle
  // is the second, and the block then runs undisturbed. The command register
  // takes the new command at the load, as the engine's does.
  reg [4:0] frame_reg = 5'd0;
  always @(posedge clk) if (frame_reg != 5'd31) frame_reg <= frame_reg + 5'd1;

  wire rst_n = 1'b1;
  wire load_start = frame_reg == 5'd0;
  wire settled = frame_reg >= 5'd2;
  wire [4:0] age = frame_reg - 5'd1;

  reg [31:0] t_reg;
  reg [`PUD_ECMD_W-1:0] cmd_reg;

  always @(posedge clk) begin
    if (frame_reg == 5'd1) t_reg <= in_time_now;
    if (load_start) cmd_reg <= in_cmd;
  end

  // Fields of the block
  wire gov = cmd_reg[`PUD_ECMD_GOV];
  wire [5:0] limit = cmd_reg[`PUD_ECMD_ITER_LIMIT];
  wire [5:0] min_iter = cmd_reg[`PUD_ECMD_MIN_ITER];
  wire [8:0] t_iter = cmd_reg[`PUD_ECMD_T_ITER];
  wire [7:0] c = cmd_reg[`PUD_ECMD_C];
  wire [7:0] r = cmd_reg[`PUD_ECMD_CB];
  wire [31:0] deadline = cmd_reg[`PUD_ECMD_DEADLINE];

  // Commands in range
  // T_ITER may take any nonzero value of its field, not only the table's
  // figures (36 to 324), and DEADLINE and TIME are free 32-bit values.
  always @(*) begin
    if (frame_reg != 5'd0) begin
      assume (limit != 6'd0);
      assume (r < c);
      if (gov) begin
        assume (min_iter != 6'd0 && min_iter <= limit);
        assume (t_iter != 9'd0);
      end
    end
  end

  // Reference terms
  // Products of n take the governor's own block count once it has been
  // checked against n here, so that the solver never has to match two
  // multipliers whose operands are equal only in value.
  wire [8:0] blocks_left = {1'b0, c - r} + ENGINES - 1;
  wire [7:0] n = blocks_left / ENGINES;
  wire [7:0] n_checked = u_gov.blocks_reg;
  wire [31:0] numerator = deadline - t_reg - T_TAIL - n * T_LOAD;
  wire negative = numerator[31];
  wire [16:0] divisor = n_checked * t_iter;
  wire beyond = !negative && numerator >= {divisor, 6'd0};
  wire in_range = !negative && !beyond;
  wire [14:0] min_cost = min_iter * t_iter;
  wire [14:0] slot_cost = T_LOAD + min_cost;

  // The backstop's product takes the governor's own operands once they have
  // been checked against n - 1 and T_LOAD + MIN_ITER x T_ITER here. Its split
  // into byte halves is the one fact that a solver finds hard, so the split
  // run proves it alone for every operand and this run takes it as given.
  wire [7:0] blocks_before = u_gov.blocks_before_reg;
  wire [14:0] slot_checked = u_gov.slot_cost_reg;
  wire [22:0] backstop_cost = blocks_before * slot_checked;
  wire [31:0] ref_backstop = deadline - T_TAIL - backstop_cost;
  wire [15:0] backstop_low = blocks_before * slot_checked[7:0];
  wire [14:0] backstop_high = blocks_before * slot_checked[14:8];
  always @(*) assume (backstop_cost == {7'd0, backstop_low} + {backstop_high, 8'd0});

  // The low j bits of q times the divisor, by Horner's rule from the oldest
  // bit down
  function [31:0] times_divisor;
    input [5:0] q;
    input [16:0] d;
    input integer j;
    integer k;
    begin
      times_divisor = 32'd0;
      for (k = j - 1; k >= 0; k = k - 1)
        times_divisor = {times_divisor[30:0], 1'b0} + (q[k] ? {15'd0, d} : 32'd0);
    end
  endfunction

  // Reference cap
  // q = floor(numerator / divisor) is the one q with q x divisor <=
  // numerator < q x divisor + divisor. We check that the divider's quotient
  // has that property, and then clamp it as the formula says. A negative
  // numerator gives a negative q, and a numerator of 64 divisors or more a q
  // above every ITER_LIMIT.
  wire [5:0] q = u_gov.quotient_reg;
  wire [31:0] q_times_divisor = times_divisor(q, divisor, 6);
  wire q_is_floor = q_times_divisor <= numerator && numerator < q_times_divisor + divisor;
  wire [5:0] q_floored = (q > min_iter) ? q : min_iter;
  wire [5:0] q_capped = (q_floored < limit) ? q_floored : limit;
  wire [5:0] ref_cap = !gov ? limit : negative ? min_iter : beyond ? limit : q_capped;

  // Results at the ports, from their step on
  wire results_right = !settled || (
      stamp == t_reg && u_gov.blocks_reg == n &&
      (age >= CAP_READY ? cap == ref_cap && capped == (gov && ref_cap < limit) : cap == limit) &&
      (!gov || age < 5'd10 || !in_range || q_is_floor) &&
      (!gov || age < BACKSTOP_READY || backstop_time == ref_backstop));

  // Steps
  // Each register that the results depend on is tied to the reference from
  // the step that writes it. The quotient so far times the divisor is
  // formed here bit by bit as the divider decides, by the same rule as
  // q_times_divisor.
  wire [31:0] remainder = {9'd0, u_gov.remainder_reg};
  reg [31:0] partial_reg;

  always @(posedge clk) begin
    if (age == 5'd3) partial_reg <= 32'd0;
    else if (u_gov.dividing_reg)
      partial_reg <= {partial_reg[30:0], 1'b0} + (!u_gov.trial[23] ? {15'd0, divisor} : 32'd0);
  end

  wire [6:0] divider_right;

  genvar j;
  generate
    for (j = 0; j <= 6; j = j + 1) begin : g_divided
      wire [31:0] place = {15'd0, divisor} << (6 - j);
      wire at_step = (j == 6) ? age >= 5'd10 : age == 4 + j;
      assign divider_right[j] = !(settled && gov && in_range && at_step) ||
          (remainder + (partial_reg << (6 - j)) == numerator && remainder < place &&
           remainder <= numerator &&
           (j == 6 || ({10'd0, u_gov.divisor_reg} == place >> 1 && q >> j == 6'd0)) &&
           partial_reg == times_divisor(q, divisor, j));
    end
  endgenerate

  wire steps_right = !settled || (
      !u_gov.load_first_reg &&
      u_gov.step_reg == ((age >= 5'd12) ? 4'd12 : age[3:0]) &&
      u_gov.dividing_reg == (age >= 5'd4 && age <= 5'd9) &&
      (!gov || u_gov.min_cost_reg == min_cost) &&
      (!gov || age < 5'd2 || (u_gov.blocks_before_reg == n - 8'd1 && u_gov.slot_cost_reg == slot_cost)) &&
      (!gov || age < 5'd3 || u_gov.numerator_reg == numerator) &&
      (!gov || age < 5'd4 || (u_gov.backstop_cost_reg == backstop_cost &&
                              u_gov.negative_reg == negative &&
                              (negative || u_gov.beyond_reg == beyond))) &&
      &divider_right);

  // Every check is asserted in every cycle and, once it has held, taken as
  // given in the cycles after, so that each cycle's check is one step of
  // work for the solver. The first cycle that fails still fails.
  reg checks_held_reg = 1'b1;
  always @(posedge clk) checks_held_reg <= results_right && steps_right;

  always @(*) begin
    assume (checks_held_reg);
    assert (results_right);
    assert (steps_right);
  end

  // Cases that the run must reach
  wire ready = settled && gov && age >= CAP_READY;

  always @(*) begin
    if (ready) begin
      cover (negative);
      cover (in_range && q < min_iter && min_iter + 6'd1 < limit);
      cover (in_range && q > min_iter && q < limit && t_reg > deadline);
      cover (beyond && limit == 6'd63);
      cover (n > 8'd1 && ref_backstop > deadline);
    end
  end
`endif

  // Governor
  pud_ldpc_gov #(
      .ENGINES(ENGINES)
  ) u_gov (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmd_accept   (in_cmd_accept),
      .cmd_in       (in_cmd_in),
      .load_start   (load_start),
      .cmd          (cmd_reg),
      .decide       (in_decide),
      .stop         (in_stop),
      .time_now     (in_time_now),
      .cap          (cap),
      .capped       (capped),
      .stamp        (stamp),
      .backstop_time(backstop_time),
      .duration     (),
      .start_eta    ()
  );

endmodule
