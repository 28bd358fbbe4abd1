// Proof harness of the governor: cap and backstop time against the interface chapter's formulas
`include "pud_defs.vh"

module gov_formal (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   load_start,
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

  // Lemmas
  // A run proves the lemma GOAL and takes every lemma below it as given, each
  // proved by a run of its own. Lemmas above GOAL are left out.
  localparam L_CONTROL = 1;
  localparam L_OPERANDS = 2;
  localparam L_FLAGS = 13;
  localparam L_DIVIDER = 14;
  localparam L_QUOTIENT = 28;
  localparam L_CAP = 29;
  localparam GOAL = `GOV_GOAL;

`define GOV_LEMMA(index, label, expr) \
  always @(*) if (GOAL == (index)) label : assert (expr); else if (GOAL > (index)) label``_given : assume (expr);

  wire [5:0] cap;
  wire capped;
  wire [31:0] stamp;
  wire [31:0] backstop_time;

  // Block timeline
  // Loads and resets come freely, and age counts from a load's first cycle.
  // Nothing is claimed before the first load, so the governor may start in
  // any state, the leftovers of earlier blocks included. The block's command
  // and its time stamp are free constants of the run: TIME must show t in
  // the first cycle of every load, and the command holds as the engine's
  // register holds it from a load to the next. A constant that never
  // changes lets the solver share every term of the formula between cycles.
  // Each is a register that keeps its own value from an unchosen start.
  reg [`PUD_ECMD_W-1:0] cmd_reg;
  reg [31:0] t_reg;
  reg valid_reg = 1'b0;
  reg first_reg;
  reg [3:0] age_reg;

  always @(posedge clk) begin
    cmd_reg <= cmd_reg;
    t_reg   <= t_reg;
    if (!rst_n) begin
      valid_reg <= 1'b0;
      first_reg <= 1'b0;
      age_reg   <= 4'd12;
    end else begin
      first_reg <= load_start;
      if (load_start) begin
        valid_reg <= 1'b1;
        age_reg   <= 4'd0;
      end else if (age_reg != 4'd12) begin
        age_reg <= age_reg + 4'd1;
      end
    end
  end

  always @(*) if (first_reg) assume (in_time_now == t_reg);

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
    assume (limit != 6'd0);
    assume (r < c);
    if (gov) begin
      assume (min_iter != 6'd0 && min_iter <= limit);
      assume (t_iter != 9'd0);
    end
  end

  // Reference terms
  wire [8:0] blocks_left = {1'b0, c - r} + ENGINES - 1;
  wire [7:0] n = blocks_left / ENGINES;
  wire [31:0] numerator = deadline - t_reg - T_TAIL - n * T_LOAD;
  wire [16:0] divisor = n * t_iter;
  wire negative = numerator[31];
  wire beyond = !negative && numerator >= {divisor, 6'd0};
  wire in_range = !negative && !beyond;
  wire [14:0] min_cost = min_iter * t_iter;
  wire [14:0] slot_cost = T_LOAD + min_cost;
  wire [7:0] blocks_before = n - 8'd1;
  wire [22:0] backstop_cost = blocks_before * slot_cost;
  wire [31:0] ref_backstop = deadline - T_TAIL - backstop_cost;

  // The low j bits of q times d, by Horner's rule from the oldest bit down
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

  // Governor registers
  wire [5:0] q = u_gov.quotient_reg;
  wire [31:0] remainder = {9'd0, u_gov.remainder_reg};

  // Control
  wire steps_right = !valid_reg || (
      age_reg <= 4'd12 && u_gov.step_reg == age_reg && u_gov.load_first_reg == first_reg &&
      first_reg == (age_reg == 4'd0) &&
      (age_reg == 4'd0 || u_gov.dividing_reg == (age_reg >= 4'd4 && age_reg <= 4'd9)));

  `GOV_LEMMA(L_CONTROL, a_steps, steps_right)

  // Operands and backstop
  // Each register is tied to the formula from the step that writes it. The
  // backstop's product is taken in two byte halves, and the split run proves
  // that split for every pair of operands, so it is taken as given here.
  wire [15:0] backstop_low = blocks_before * slot_cost[7:0];
  wire [14:0] backstop_high = blocks_before * slot_cost[14:8];
  wire split_right = backstop_cost == {7'd0, backstop_low} + {backstop_high, 8'd0};

  wire stamp_right = !valid_reg || age_reg < 4'd1 || stamp == t_reg;
  wire blocks_right = !valid_reg || age_reg < 4'd1 || u_gov.blocks_reg == n;
  wire min_cost_right = !valid_reg || age_reg < 4'd1 || u_gov.min_cost_reg == min_cost;
  wire block_iter_right = !valid_reg || age_reg < 4'd2 || u_gov.block_iter_reg == divisor;
  wire block_load_right = !valid_reg || age_reg < 4'd2 || u_gov.block_load_reg == n * T_LOAD;
  wire blocks_before_right = !valid_reg || age_reg < 4'd2 || u_gov.blocks_before_reg == blocks_before;
  wire slot_cost_right = !valid_reg || age_reg < 4'd2 || u_gov.slot_cost_reg == slot_cost;
  wire numerator_right = !valid_reg || age_reg < 4'd3 || u_gov.numerator_reg == numerator;
  wire halves_right = !valid_reg || age_reg < 4'd3 || (
      u_gov.backstop_low_reg == backstop_low && u_gov.backstop_high_reg == backstop_high);
  wire backstop_cost_right = !valid_reg || age_reg < 4'd4 || u_gov.backstop_cost_reg == backstop_cost;
  wire backstop_right = !valid_reg || age_reg < BACKSTOP_READY || backstop_time == ref_backstop;

  always @(*) if (GOAL == L_OPERANDS + 9) g_split : assume (split_right);

  `GOV_LEMMA(L_OPERANDS, a_stamp, stamp_right)
  `GOV_LEMMA(L_OPERANDS + 1, a_blocks, blocks_right)
  `GOV_LEMMA(L_OPERANDS + 2, a_min_cost, min_cost_right)
  `GOV_LEMMA(L_OPERANDS + 3, a_block_iter, block_iter_right)
  `GOV_LEMMA(L_OPERANDS + 4, a_block_load, block_load_right)
  `GOV_LEMMA(L_OPERANDS + 5, a_blocks_before, blocks_before_right)
  `GOV_LEMMA(L_OPERANDS + 6, a_slot_cost, slot_cost_right)
  `GOV_LEMMA(L_OPERANDS + 7, a_numerator, numerator_right)
  `GOV_LEMMA(L_OPERANDS + 8, a_halves, halves_right)
  `GOV_LEMMA(L_OPERANDS + 9, a_backstop_cost, backstop_cost_right)
  `GOV_LEMMA(L_OPERANDS + 10, a_backstop, backstop_right)

  // Divider
  // The numerator and the divisor hold while the divider runs, so they act
  // as free constants, and from here on they are the formula's own terms.
  // Step j of the invariant holds after j restoring steps. The quotient so
  // far times the divisor is summed here as the divider decides each bit, so
  // that no step's invariant holds a product, and a second lemma ties that
  // sum to the quotient.
  wire flags_right = !valid_reg || age_reg < 4'd4 || (
      u_gov.negative_reg == negative && (negative || u_gov.beyond_reg == beyond));

  `GOV_LEMMA(L_FLAGS, a_flags, flags_right)

  reg [31:0] partial_reg;

  always @(posedge clk) begin
    if (age_reg == 4'd3) partial_reg <= 32'd0;
    else if (age_reg >= 4'd4 && age_reg <= 4'd9)
      partial_reg <= {partial_reg[30:0], 1'b0} + (u_gov.trial[23] ? 32'd0 : {15'd0, divisor});
  end

  wire [6:0] divider_right;
  wire [6:0] partial_right;

  genvar j;
  generate
    for (j = 0; j <= 6; j = j + 1) begin : g_divided
      wire [31:0] place = {15'd0, divisor} << (6 - j);
      wire at_step = (j == 6) ? age_reg >= 4'd10 : age_reg == 4 + j;
      assign divider_right[j] = !(valid_reg && in_range && at_step) || (
          remainder + (partial_reg << (6 - j)) == numerator &&
          remainder <= numerator && remainder < place &&
          (j == 6 || ({10'd0, u_gov.divisor_reg} == place >> 1 && q >> j == 6'd0)));
      assign partial_right[j] = !(valid_reg && at_step) ||
          partial_reg == times_divisor(q, divisor, j);
    end
  endgenerate

  `GOV_LEMMA(L_DIVIDER, a_divider_step0, divider_right[0])
  `GOV_LEMMA(L_DIVIDER + 1, a_partial_step0, partial_right[0])
  `GOV_LEMMA(L_DIVIDER + 2, a_divider_step1, divider_right[1])
  `GOV_LEMMA(L_DIVIDER + 3, a_partial_step1, partial_right[1])
  `GOV_LEMMA(L_DIVIDER + 4, a_divider_step2, divider_right[2])
  `GOV_LEMMA(L_DIVIDER + 5, a_partial_step2, partial_right[2])
  `GOV_LEMMA(L_DIVIDER + 6, a_divider_step3, divider_right[3])
  `GOV_LEMMA(L_DIVIDER + 7, a_partial_step3, partial_right[3])
  `GOV_LEMMA(L_DIVIDER + 8, a_divider_step4, divider_right[4])
  `GOV_LEMMA(L_DIVIDER + 9, a_partial_step4, partial_right[4])
  `GOV_LEMMA(L_DIVIDER + 10, a_divider_step5, divider_right[5])
  `GOV_LEMMA(L_DIVIDER + 11, a_partial_step5, partial_right[5])
  `GOV_LEMMA(L_DIVIDER + 12, a_divider_step6, divider_right[6])
  `GOV_LEMMA(L_DIVIDER + 13, a_partial_step6, partial_right[6])

  // Results
  // floor(N / d) is the one q with q d <= N < q d + d, so the divider's
  // quotient stands in for it once it has that property. A negative
  // numerator gives MIN_ITER, and one of 64 divisors or more gives
  // ITER_LIMIT.
  wire [31:0] q_times_divisor = times_divisor(q, divisor, 6);
  wire [5:0] q_floored = (q > min_iter) ? q : min_iter;
  wire [5:0] q_capped = (q_floored < limit) ? q_floored : limit;
  wire [5:0] ref_cap = !gov ? limit : negative ? min_iter : beyond ? limit : q_capped;

  wire quotient_right = !(valid_reg && in_range && age_reg >= 4'd10) || (
      q_times_divisor <= numerator && numerator < q_times_divisor + {15'd0, divisor});
  wire cap_right = !valid_reg || age_reg < 4'd1 || (age_reg >= CAP_READY ? cap == ref_cap : cap == limit);
  wire capped_right = !valid_reg || age_reg < 4'd1 || capped == (gov && cap < limit);

  `GOV_LEMMA(L_QUOTIENT, a_quotient, quotient_right)
  `GOV_LEMMA(L_CAP, a_cap, cap_right)
  `GOV_LEMMA(L_CAP + 1, a_capped, capped_right)

  // Cases that the cover run must reach
  wire ready = valid_reg && gov && age_reg >= CAP_READY;

  always @(*) begin
    if (GOAL == L_CAP && ready) begin
      cover (negative);
      cover (in_range && q < min_iter && min_iter + 6'd1 < limit);
      cover (in_range && q > min_iter && q < limit && t_reg > deadline);
      cover (beyond && limit == 6'd63);
      cover (n > 8'd1 && ref_backstop > deadline);
    end
  end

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
