// Governor fields of each block, from its load to its header
//
// We take TIME ourselves in the first cycle of each block's APP load (the
// engine's state moving from idle to load) together with the block's
// MIN_ITER, ITER_LIMIT and GOV. When the block's header leaves, its T must be
// that TIME, its cap must lie between MIN_ITER and ITER_LIMIT (and be
// ITER_LIMIT without GOV), and it must have run at most its cap. The count of
// blocks checked is printed at the end, and the engine tests fail without it.
// The governor's steps are checked too, each against the interface chapter's
// formulas from the step that writes it, as the lemmas of the governor proof
// state them.
`include "pud_defs.vh"

module pud_engine_gov_chk (
    input wire                   clk,
    input wire                   rst_n,
    input wire [            1:0] state,
    input wire [`PUD_ECMD_W-1:0] cmd,
    input wire [`PUD_TIME_W-1:0] time_now,
    input wire                   m_dec_valid,
    input wire                   m_dec_ready,
    input wire                   m_dec_last,
    input wire [`PUD_DHDR_W-1:0] m_dec_hdr,

    // Governor steps
    input wire [            3:0] gov_step,
    input wire                   gov_load_first,
    input wire                   gov_dividing,
    input wire                   gov_trial_negative,
    input wire [`PUD_TIME_W-1:0] gov_stamp,
    input wire [            7:0] gov_blocks,
    input wire [           14:0] gov_min_cost,
    input wire [           16:0] gov_block_iter,
    input wire [           15:0] gov_block_load,
    input wire [            7:0] gov_blocks_before,
    input wire [           14:0] gov_slot_cost,
    input wire [`PUD_TIME_W-1:0] gov_numerator,
    input wire [           15:0] gov_backstop_low,
    input wire [           14:0] gov_backstop_high,
    input wire [           22:0] gov_backstop_cost,
    input wire [`PUD_TIME_W-1:0] gov_backstop_time,
    input wire                   gov_negative,
    input wire                   gov_beyond,
    input wire [           22:0] gov_remainder,
    input wire [           21:0] gov_divisor,
    input wire [            5:0] gov_quotient,
    input wire [            5:0] gov_cap,
    input wire                   gov_capped
);

  localparam S_IDLE = 2'd0;
  localparam S_LOAD = 2'd1;
  localparam SLOTS = 4;

  reg [1:0] state_prev_reg;
  reg first_beat_reg;
  reg [7:0] loaded_count_reg;
  reg [7:0] left_count_reg;
  reg [`PUD_TIME_W-1:0] stamp[0:SLOTS-1];
  reg [5:0] min_iter[0:SLOTS-1];
  reg [5:0] limit[0:SLOTS-1];
  reg gov[0:SLOTS-1];
  integer checked = 0;

  wire load_first = state == S_LOAD && state_prev_reg == S_IDLE;
  wire [1:0] head = left_count_reg[1:0];
  wire header_out = m_dec_valid && m_dec_ready && first_beat_reg;
  wire [5:0] cap = m_dec_hdr[`PUD_DHDR_CAP];
  wire [5:0] iters = m_dec_hdr[`PUD_DHDR_ITERS];

  always @(posedge clk) begin
    if (!rst_n) begin
      state_prev_reg   <= S_IDLE;
      first_beat_reg   <= 1'b1;
      loaded_count_reg <= 8'd0;
      left_count_reg   <= 8'd0;
    end else begin
      state_prev_reg <= state;
      if (m_dec_valid && m_dec_ready) first_beat_reg <= m_dec_last;
      if (load_first) begin
        stamp[loaded_count_reg[1:0]]    <= time_now;
        min_iter[loaded_count_reg[1:0]] <= cmd[`PUD_ECMD_MIN_ITER];
        limit[loaded_count_reg[1:0]]    <= cmd[`PUD_ECMD_ITER_LIMIT];
        gov[loaded_count_reg[1:0]]      <= cmd[`PUD_ECMD_GOV];
        loaded_count_reg                <= loaded_count_reg + 8'd1;
      end
      if (header_out) begin
        left_count_reg <= left_count_reg + 8'd1;
        checked <= checked + 1;
      end
    end
  end

  a_header_after_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_out |-> loaded_count_reg != left_count_reg)
  else $error("engine governor: a header left with no block loaded");

  a_stamp_at_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_out |-> m_dec_hdr[`PUD_DHDR_T] == stamp[head])
  else $error("engine governor: stamp %h, but TIME was %h in the first cycle of the load",
               m_dec_hdr[`PUD_DHDR_T], stamp[head]);

  a_cap_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_out |-> (gov[head] ? cap >= min_iter[head] : cap == limit[head]) && cap <= limit[head])
  else $error("engine governor: cap %0d outside MIN_ITER %0d to ITER_LIMIT %0d (GOV %0d)", cap,
               min_iter[head], limit[head], gov[head]);

  a_iters_in_cap :
  assert property (@(posedge clk) disable iff (!rst_n) header_out |-> iters >= 1 && iters <= cap)
  else $error("engine governor: %0d iterations against a cap of %0d", iters, cap);

  a_capped_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_out |-> m_dec_hdr[`PUD_DHDR_CAPPED] == (gov[head] && cap < limit[head]) &&
                     m_dec_hdr[`PUD_DHDR_GOV] == gov[head])
  else $error("engine governor: CAPPED or GOV of the header wrong");

  a_loads_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      loaded_count_reg - left_count_reg <= SLOTS)
  else $error("engine governor: more than %0d blocks between load and header", SLOTS);

  // Governor steps
  // Age counts from the first cycle of the load, which is where TIME is
  // taken, and the command is the engine's own register.
  localparam T_LOAD = 160;
`ifdef PUD_SMALL
  localparam ENGINES = 1;
  localparam T_TAIL = 200;
`else
  localparam ENGINES = 2;
  localparam T_TAIL = 320;
`endif

  reg valid_reg;
  reg [3:0] age_reg;
  reg [`PUD_TIME_W-1:0] t_reg;
  reg [31:0] partial_reg;
  wire [3:0] age = load_first ? 4'd0 : age_reg;
  wire [`PUD_TIME_W-1:0] t = load_first ? time_now : t_reg;

  wire block_gov = cmd[`PUD_ECMD_GOV];
  wire [5:0] block_limit = cmd[`PUD_ECMD_ITER_LIMIT];
  wire [5:0] block_min_iter = cmd[`PUD_ECMD_MIN_ITER];
  wire [8:0] t_iter = cmd[`PUD_ECMD_T_ITER];
  wire [7:0] c = cmd[`PUD_ECMD_C];
  wire [7:0] r = cmd[`PUD_ECMD_CB];
  wire [31:0] deadline = cmd[`PUD_ECMD_DEADLINE];

  wire [8:0] blocks_left = {1'b0, c - r} + ENGINES - 1;
  wire [7:0] n = blocks_left / ENGINES;
  wire [31:0] numerator = deadline - t - T_TAIL - n * T_LOAD;
  wire [16:0] divisor = n * t_iter;
  wire negative = numerator[31];
  wire beyond = !negative && numerator >= {divisor, 6'd0};
  wire in_range = !negative && !beyond;
  wire [14:0] min_cost = block_min_iter * t_iter;
  wire [14:0] slot_cost = T_LOAD + min_cost;
  wire [7:0] blocks_before = n - 8'd1;
  wire [22:0] backstop_cost = blocks_before * slot_cost;
  wire [31:0] remainder = {9'd0, gov_remainder};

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

  wire [31:0] q_times_divisor = times_divisor(gov_quotient, divisor, 6);
  wire [5:0] q_floored = (gov_quotient > block_min_iter) ? gov_quotient : block_min_iter;
  wire [5:0] q_capped = (q_floored < block_limit) ? q_floored : block_limit;
  wire [5:0] ref_cap = !block_gov ? block_limit : negative ? block_min_iter :
                       beyond ? block_limit : q_capped;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
      age_reg   <= 4'd12;
    end else begin
      if (load_first) begin
        valid_reg <= 1'b1;
        age_reg   <= 4'd1;
        t_reg     <= time_now;
      end else if (age_reg != 4'd12) begin
        age_reg <= age_reg + 4'd1;
      end
    end
    if (age == 4'd3) partial_reg <= 32'd0;
    else if (age >= 4'd4 && age <= 4'd9)
      partial_reg <= {partial_reg[30:0], 1'b0} + (gov_trial_negative ? 32'd0 : {15'd0, divisor});
  end

  a_gov_steps :
  assert property (@(posedge clk) disable iff (!rst_n) valid_reg || load_first |->
      gov_step == age && gov_load_first == (age == 4'd0) &&
      (age == 4'd0 || gov_dividing == (age >= 4'd4 && age <= 4'd9)))
  else $error("engine governor: step %0d at age %0d", gov_step, age);

  a_gov_stamp :
  assert property (@(posedge clk) disable iff (!rst_n) valid_reg && age >= 4'd1 |-> gov_stamp == t)
  else $error("engine governor: stamp %h against TIME %h", gov_stamp, t);

  a_gov_step1 :
  assert property (@(posedge clk) disable iff (!rst_n) valid_reg && age >= 4'd1 |->
      gov_blocks == n && gov_min_cost == min_cost)
  else $error("engine governor: block count %0d or MIN_ITER cost %0d wrong", gov_blocks, gov_min_cost);

  a_gov_step2 :
  assert property (@(posedge clk) disable iff (!rst_n) valid_reg && age >= 4'd2 |->
      gov_block_iter == divisor && gov_block_load == n * T_LOAD &&
      gov_blocks_before == blocks_before && gov_slot_cost == slot_cost)
  else $error("engine governor: products of step 2 wrong");

  a_gov_numerator :
  assert property (@(posedge clk) disable iff (!rst_n) valid_reg && age >= 4'd3 |->
      gov_numerator == numerator)
  else $error("engine governor: numerator %h against %h", gov_numerator, numerator);

  a_gov_halves :
  assert property (@(posedge clk) disable iff (!rst_n) valid_reg && age >= 4'd3 |->
      gov_backstop_low == blocks_before * slot_cost[7:0] &&
      gov_backstop_high == blocks_before * slot_cost[14:8])
  else $error("engine governor: backstop halves wrong");

  a_gov_backstop_cost :
  assert property (@(posedge clk) disable iff (!rst_n) valid_reg && age >= 4'd4 |->
      gov_backstop_cost == backstop_cost)
  else $error("engine governor: backstop cost %0d against %0d", gov_backstop_cost, backstop_cost);

  a_gov_backstop :
  assert property (@(posedge clk) disable iff (!rst_n) valid_reg && age >= 4'd5 |->
      gov_backstop_time == deadline - T_TAIL - backstop_cost)
  else $error("engine governor: backstop time %h against %h", gov_backstop_time,
               deadline - T_TAIL - backstop_cost);

  a_gov_flags :
  assert property (@(posedge clk) disable iff (!rst_n) valid_reg && age >= 4'd4 |->
      gov_negative == negative && (negative || gov_beyond == beyond))
  else $error("engine governor: numerator sign or range flag wrong");

  genvar j;
  generate
    for (j = 0; j <= 6; j = j + 1) begin : g_divided
      wire [31:0] place = {15'd0, divisor} << (6 - j);
      wire at_step = (j == 6) ? age >= 4'd10 : age == 4 + j;

      a_gov_divider :
      assert property (@(posedge clk) disable iff (!rst_n) valid_reg && in_range && at_step |->
          remainder + (partial_reg << (6 - j)) == numerator && remainder <= numerator &&
          remainder < place && (j == 6 || ({10'd0, gov_divisor} == place >> 1 && gov_quotient >> j == 6'd0)))
      else $error("engine governor: divider wrong after step %0d", j);

      a_gov_partial :
      assert property (@(posedge clk) disable iff (!rst_n) valid_reg && in_range && at_step |->
          partial_reg == times_divisor(gov_quotient, divisor, j))
      else $error("engine governor: quotient %0d does not match its partial product after step %0d",
                   gov_quotient, j);
    end
  endgenerate

  a_gov_quotient :
  assert property (@(posedge clk) disable iff (!rst_n) valid_reg && in_range && age >= 4'd10 |->
      q_times_divisor <= numerator && numerator < q_times_divisor + {15'd0, divisor})
  else $error("engine governor: quotient %0d is not floor(%0d / %0d)", gov_quotient, numerator, divisor);

  a_gov_cap :
  assert property (@(posedge clk) disable iff (!rst_n) valid_reg && age >= 4'd1 |->
      (age >= 4'd11 ? gov_cap == ref_cap : gov_cap == block_limit))
  else $error("engine governor: cap %0d at age %0d, expected %0d", gov_cap, age,
               age >= 4'd11 ? ref_cap : block_limit);

  a_gov_capped :
  assert property (@(posedge clk) disable iff (!rst_n) valid_reg && age >= 4'd1 |->
      gov_capped == (block_gov && gov_cap < block_limit))
  else $error("engine governor: CAPPED wrong");

  final $display("engine governor: %0d blocks checked", checked);

endmodule
