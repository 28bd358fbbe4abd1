// Equivalence of the governor and a mutant of it, from reset
//
// Both copies take the same free inputs, with the command held as the
// engine's command register holds it. The run with GOV_EQUIV_REGS proves that
// every register but the backstop time, and so every other output, agrees in
// every cycle. The run without it takes that as given and proves the backstop
// time equal in every cycle from step 6 of a load until the next load, which
// covers every decision that can read it. The run with GOV_EQUIV_PORTS
// compares every output in every cycle.
`include "pud_defs.vh"

module gov_equiv (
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

  localparam OUT_W = `PUD_ITER_W + 1 + 32 + `PUD_DURATION_W + `PUD_ETA_W;
  localparam BACKSTOP_READ = 6;
  localparam AGE_MAX = 15;

  // Reset in the first cycle, and at any time after
  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  wire rst_n = !init_reg && in_rst_n;

  // Block in the engine, with its command new from the stamp cycle on
  reg stamp_cycle_reg;
  reg block_reg;
  reg [3:0] age_reg;
  reg [`PUD_ECMD_W-1:0] cmd_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stamp_cycle_reg <= 1'b0;
      block_reg       <= 1'b0;
      age_reg         <= 4'd0;
    end else begin
      stamp_cycle_reg <= in_load_start;
      if (stamp_cycle_reg) begin
        block_reg <= 1'b1;
        age_reg   <= 4'd1;
      end else if (age_reg != AGE_MAX) begin
        age_reg <= age_reg + 4'd1;
      end
    end
    cmd_last_reg <= in_cmd;
  end

  always @(*) begin
    if (!init_reg && !stamp_cycle_reg) assume (in_cmd == cmd_last_reg);
  end

  wire [OUT_W-1:0] gold_out;
  wire [OUT_W-1:0] mutant_out;
  wire [31:0] gold_backstop;
  wire [31:0] mutant_backstop;

  pud_ldpc_gov u_gold (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmd_accept   (in_cmd_accept),
      .cmd_in       (in_cmd_in),
      .load_start   (in_load_start),
      .cmd          (in_cmd),
      .decide       (in_decide),
      .stop         (in_stop),
      .time_now     (in_time_now),
      .cap          (gold_out[`PUD_ITER_W-1:0]),
      .capped       (gold_out[`PUD_ITER_W]),
      .stamp        (gold_out[`PUD_ITER_W+32:`PUD_ITER_W+1]),
      .backstop_time(gold_backstop),
      .duration     (gold_out[OUT_W-`PUD_ETA_W-1:`PUD_ITER_W+33]),
      .start_eta    (gold_out[OUT_W-1:OUT_W-`PUD_ETA_W])
  );

  pud_ldpc_gov_mutant u_mutant (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmd_accept   (in_cmd_accept),
      .cmd_in       (in_cmd_in),
      .load_start   (in_load_start),
      .cmd          (in_cmd),
      .decide       (in_decide),
      .stop         (in_stop),
      .time_now     (in_time_now),
      .cap          (mutant_out[`PUD_ITER_W-1:0]),
      .capped       (mutant_out[`PUD_ITER_W]),
      .stamp        (mutant_out[`PUD_ITER_W+32:`PUD_ITER_W+1]),
      .backstop_time(mutant_backstop),
      .duration     (mutant_out[OUT_W-`PUD_ETA_W-1:`PUD_ITER_W+33]),
      .start_eta    (mutant_out[OUT_W-1:OUT_W-`PUD_ETA_W])
  );

  // Outputs
  wire read_window = block_reg && !stamp_cycle_reg && age_reg >= BACKSTOP_READ;

`ifdef GOV_EQUIV_PORTS
  always @(*) begin
    if (rst_n) assert (gold_out == mutant_out && gold_backstop == mutant_backstop);
  end
`else
`ifdef GOV_EQUIV_REGS
`define GOV_EQUIV_SAME assert
`else
`define GOV_EQUIV_SAME assume
`endif
  // Every register but the backstop time
  always @(*) begin
    if (rst_n) begin
`ifdef GOV_EQUIV_REGS
      assert (gold_out == mutant_out);
`endif
      `GOV_EQUIV_SAME (u_mutant.step_reg == u_gold.step_reg);
      `GOV_EQUIV_SAME (u_mutant.load_first_reg == u_gold.load_first_reg);
      `GOV_EQUIV_SAME (u_mutant.stamp_reg == u_gold.stamp_reg);
      `GOV_EQUIV_SAME (u_mutant.blocks_reg == u_gold.blocks_reg);
      `GOV_EQUIV_SAME (u_mutant.blocks_before_reg == u_gold.blocks_before_reg);
      `GOV_EQUIV_SAME (u_mutant.block_iter_reg == u_gold.block_iter_reg);
      `GOV_EQUIV_SAME (u_mutant.block_load_reg == u_gold.block_load_reg);
      `GOV_EQUIV_SAME (u_mutant.min_cost_reg == u_gold.min_cost_reg);
      `GOV_EQUIV_SAME (u_mutant.slot_cost_reg == u_gold.slot_cost_reg);
      `GOV_EQUIV_SAME (u_mutant.backstop_low_reg == u_gold.backstop_low_reg);
      `GOV_EQUIV_SAME (u_mutant.backstop_high_reg == u_gold.backstop_high_reg);
      `GOV_EQUIV_SAME (u_mutant.backstop_cost_reg == u_gold.backstop_cost_reg);
      `GOV_EQUIV_SAME (u_mutant.numerator_reg == u_gold.numerator_reg);
      `GOV_EQUIV_SAME (u_mutant.negative_reg == u_gold.negative_reg);
      `GOV_EQUIV_SAME (u_mutant.beyond_reg == u_gold.beyond_reg);
      `GOV_EQUIV_SAME (u_mutant.dividing_reg == u_gold.dividing_reg);
      `GOV_EQUIV_SAME (u_mutant.remainder_reg == u_gold.remainder_reg);
      `GOV_EQUIV_SAME (u_mutant.divisor_reg == u_gold.divisor_reg);
      `GOV_EQUIV_SAME (u_mutant.quotient_reg == u_gold.quotient_reg);
      `GOV_EQUIV_SAME (u_mutant.cap_reg == u_gold.cap_reg);
      `GOV_EQUIV_SAME (u_mutant.running_reg == u_gold.running_reg);
      `GOV_EQUIV_SAME (u_mutant.duration_reg == u_gold.duration_reg);
      `GOV_EQUIV_SAME (u_mutant.accept_reg == u_gold.accept_reg);
      `GOV_EQUIV_SAME (u_mutant.accept_limit_reg == u_gold.accept_limit_reg);
      `GOV_EQUIV_SAME (u_mutant.accept_t_iter_reg == u_gold.accept_t_iter_reg);
      `GOV_EQUIV_SAME (u_mutant.accept_cost_reg == u_gold.accept_cost_reg);
      `GOV_EQUIV_SAME (u_mutant.block_limit_cost_reg == u_gold.block_limit_cost_reg);
      `GOV_EQUIV_SAME (u_mutant.load_cost_reg == u_gold.load_cost_reg);
      `GOV_EQUIV_SAME (u_mutant.queued_reg == u_gold.queued_reg);
      `GOV_EQUIV_SAME (u_mutant.left_reg == u_gold.left_reg);
      `GOV_EQUIV_SAME (u_mutant.eta_reg == u_gold.eta_reg);
    end
  end

`ifndef GOV_EQUIV_REGS
  // The backstop time where the engine reads it, with the step count tied
  // to the load so that the induction closes
  wire [3:0] step = (age_reg >= 4'd12) ? 4'd12 : age_reg;

  always @(*) begin
    if (rst_n) begin
      assert (u_gold.load_first_reg == stamp_cycle_reg);
      if (stamp_cycle_reg) assert (u_gold.step_reg == 4'd0);
      else if (!block_reg) assert (u_gold.step_reg == 4'd12);
      else assert (u_gold.step_reg == step);
      if (read_window) assert (gold_backstop == mutant_backstop);
    end
  end
`endif
`undef GOV_EQUIV_SAME
`endif

endmodule
