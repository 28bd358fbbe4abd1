// Slot-deadline governor of the LDPC engine
//
// In the first cycle of a block's APP load we take the time stamp t and work
// out the block's iteration cap and the backstop time, one step a cycle, with
// a six-step restoring divider for the quotient. Everything is settled a few
// cycles into the load, long before the first decision. The unit also keeps
// the cycles from t to the stop decision and the start estimate that the
// scheduler reads.
`include "pud_defs.vh"

module pud_ldpc_gov #(
    parameter ENGINES = `PUD_ENGINES
) (
    input wire clk,
    input wire rst_n,

    // Commands accepted by the engine
    input wire cmd_accept,
    // verilator lint_off UNUSEDSIGNAL
    input wire [`PUD_ECMD_W-1:0] cmd_in,
    // verilator lint_on UNUSEDSIGNAL

    // Block in the engine, from the first cycle of its load to its stop
    input wire load_start,
    // verilator lint_off UNUSEDSIGNAL
    input wire [`PUD_ECMD_W-1:0] cmd,
    // verilator lint_on UNUSEDSIGNAL
    input wire                   decide,
    input wire                   stop,

    input wire [`PUD_TIME_W-1:0] time_now,

    output wire [    `PUD_ITER_W-1:0] cap,
    output wire                       capped,
    output wire [    `PUD_TIME_W-1:0] stamp,
    output wire [    `PUD_TIME_W-1:0] backstop_time,
    output wire [`PUD_DURATION_W-1:0] duration,
    output wire [     `PUD_ETA_W-1:0] start_eta
);

  localparam TIME_W = `PUD_TIME_W;
  localparam T_LOAD = `PUD_T_LOAD;
  localparam T_TAIL = `PUD_T_TAIL;
  localparam STEPS = 4'd12;

  wire gov = cmd[`PUD_ECMD_GOV];
  wire [5:0] limit = cmd[`PUD_ECMD_ITER_LIMIT];
  wire [5:0] min_iter = cmd[`PUD_ECMD_MIN_ITER];
  wire [8:0] t_iter = cmd[`PUD_ECMD_T_ITER];
  wire [TIME_W-1:0] deadline = cmd[`PUD_ECMD_DEADLINE];
  wire [7:0] blocks_left = cmd[`PUD_ECMD_C] - cmd[`PUD_ECMD_CB];

  // Blocks of the job still to come on this engine, this one included
  function [7:0] per_engine;
    input [7:0] count;
    begin
      if (ENGINES == 2) per_engine = {1'b0, count[7:1]} + {7'd0, count[0]};
      else per_engine = count;
    end
  endfunction

  // Step count from the time stamp
  reg [3:0] step_reg;
  reg load_first_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_first_reg <= 1'b0;
      step_reg       <= STEPS;
    end else begin
      load_first_reg <= load_start;
      if (load_start) step_reg <= 4'd0;
      else if (step_reg != STEPS) step_reg <= step_reg + 4'd1;
    end
  end

  // Operands
  // Widths are the largest values that the fields can give: T_LOAD plus
  // MIN_ITER T_ITER stays below 2^15, and the backstop cost below 2^23.
  reg [TIME_W-1:0] stamp_reg;
  reg [7:0] blocks_reg;
  reg [7:0] blocks_before_reg;
  reg [16:0] block_iter_reg;
  reg [15:0] block_load_reg;
  reg [14:0] min_cost_reg;
  reg [14:0] slot_cost_reg;
  reg [15:0] backstop_low_reg;
  reg [14:0] backstop_high_reg;
  reg [22:0] backstop_cost_reg;
  reg [TIME_W-1:0] numerator_reg;
  reg [TIME_W-1:0] backstop_time_reg;

  // The backstop's product is taken in two byte halves, so that no step
  // holds a multiply wider than the divider's own steps.
  always @(posedge clk) begin
    if (!rst_n) begin
      stamp_reg         <= {TIME_W{1'b0}};
      blocks_reg        <= 8'd0;
      min_cost_reg      <= 15'd0;
      block_iter_reg    <= 17'd0;
      block_load_reg    <= 16'd0;
      blocks_before_reg <= 8'd0;
      slot_cost_reg     <= 15'd0;
      numerator_reg     <= {TIME_W{1'b0}};
      backstop_low_reg  <= 16'd0;
      backstop_high_reg <= 15'd0;
      backstop_cost_reg <= 23'd0;
      backstop_time_reg <= {TIME_W{1'b0}};
    end else begin
      if (load_first_reg) begin
        stamp_reg    <= time_now;
        blocks_reg   <= per_engine(blocks_left);
        min_cost_reg <= min_iter * t_iter;
      end
      if (step_reg == 4'd1) begin
        block_iter_reg    <= blocks_reg * t_iter;
        block_load_reg    <= blocks_reg * T_LOAD;
        blocks_before_reg <= blocks_reg - 8'd1;
        slot_cost_reg     <= T_LOAD + min_cost_reg;
      end
      if (step_reg == 4'd2) begin
        numerator_reg <= deadline - stamp_reg - (T_TAIL + {16'd0, block_load_reg});
        backstop_low_reg  <= blocks_before_reg * slot_cost_reg[7:0];
        backstop_high_reg <= blocks_before_reg * slot_cost_reg[14:8];
      end
      if (step_reg == 4'd3)
        backstop_cost_reg <= {7'd0, backstop_low_reg} + {backstop_high_reg, 8'd0};
      if (step_reg == 4'd4) backstop_time_reg <= deadline - T_TAIL - {9'd0, backstop_cost_reg};
    end
  end

  // Quotient, six restoring steps
  // A numerator of 64 divisors or more gives the limit anyway, so the
  // remainder only needs the 23 bits below that. The divisor starts at 32
  // times n T_ITER and halves every step, and each quotient bit shifts in
  // from the right, so no step shifts by a count.
  reg negative_reg;
  reg beyond_reg;
  reg dividing_reg;
  reg [22:0] remainder_reg;
  reg [21:0] divisor_reg;
  reg [5:0] quotient_reg;
  wire [23:0] trial = {1'b0, remainder_reg} - {2'b0, divisor_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      dividing_reg  <= 1'b0;
      negative_reg  <= 1'b0;
      beyond_reg    <= 1'b0;
      remainder_reg <= 23'd0;
      divisor_reg   <= 22'd0;
      quotient_reg  <= 6'd0;
    end else begin
      dividing_reg <= step_reg >= 4'd3 && step_reg <= 4'd8;
      if (step_reg == 4'd3) begin
        negative_reg  <= numerator_reg[TIME_W-1];
        beyond_reg    <= numerator_reg >= {block_iter_reg, 6'd0};
        remainder_reg <= numerator_reg[22:0];
        divisor_reg   <= {block_iter_reg, 5'd0};
        quotient_reg  <= 6'd0;
      end else if (dividing_reg) begin
        if (!trial[23]) remainder_reg <= trial[22:0];
        divisor_reg  <= {1'b0, divisor_reg[21:1]};
        quotient_reg <= {quotient_reg[4:0], !trial[23]};
      end
    end
  end

  // Cap, the limit until the quotient is known
  reg [5:0] cap_reg;
  wire [6:0] quotient = negative_reg ? 7'd0 : beyond_reg ? 7'd64 : {1'b0, quotient_reg};
  wire [6:0] floored = (quotient > {1'b0, min_iter}) ? quotient : {1'b0, min_iter};

  always @(posedge clk) begin
    if (!rst_n) begin
      cap_reg <= 6'd0;
    end else if (load_first_reg) begin
      cap_reg <= limit;
    end else if (step_reg == 4'd10 && gov) begin
      cap_reg <= (floored < {1'b0, limit}) ? floored[5:0] : limit;
    end
  end

  // Cycles from the time stamp to the decision, held from the stop on
  reg [`PUD_DURATION_W-1:0] duration_reg;
  reg running_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg  <= 1'b0;
      duration_reg <= {`PUD_DURATION_W{1'b0}};
    end else begin
      if (load_start) running_reg <= 1'b1;
      else if (stop) running_reg <= 1'b0;

      if (load_start) duration_reg <= {`PUD_DURATION_W{1'b0}};
      else if (running_reg && !stop && duration_reg != {`PUD_DURATION_W{1'b1}})
        duration_reg <= duration_reg + 1'b1;
    end
  end

  // Start estimate
  // Every accepted command adds its whole decode at ITER_LIMIT, and takes it
  // off again when its load starts. The block in the engine counts with the
  // iterations left to its cap.
  localparam ETA_W = `PUD_ETA_W;

  reg accept_reg;
  reg [5:0] accept_limit_reg;
  reg [8:0] accept_t_iter_reg;
  reg [14:0] accept_cost_reg;
  reg [14:0] block_limit_cost_reg;
  reg [14:0] load_cost_reg;
  reg [ETA_W-1:0] queued_reg;
  reg [ETA_W-1:0] left_reg;
  reg [ETA_W-1:0] eta_reg;
  wire [14:0] cap_cost = cap_reg * t_iter;
  wire [ETA_W:0] eta_sum = {1'b0, queued_reg} + {1'b0, left_reg};

  // Both changes of the queued sum come from registers that are 0 when
  // idle, so its update is one add and one subtract with no select.
  always @(posedge clk) begin
    if (!rst_n) begin
      accept_limit_reg     <= 6'd0;
      accept_t_iter_reg    <= 9'd0;
      block_limit_cost_reg <= 15'd0;
      accept_reg           <= 1'b0;
      accept_cost_reg      <= 15'd0;
      load_cost_reg        <= 15'd0;
      queued_reg           <= {ETA_W{1'b0}};
      left_reg             <= {ETA_W{1'b0}};
      eta_reg              <= {ETA_W{1'b0}};
    end else begin
      accept_limit_reg     <= cmd_in[`PUD_ECMD_ITER_LIMIT];
      accept_t_iter_reg    <= cmd_in[`PUD_ECMD_T_ITER];
      block_limit_cost_reg <= limit * t_iter;
      accept_reg      <= cmd_accept;
      accept_cost_reg <= accept_reg ? T_LOAD + accept_limit_reg * accept_t_iter_reg : 15'd0;
      load_cost_reg   <= (step_reg == 4'd1) ? T_LOAD + block_limit_cost_reg : 15'd0;
      queued_reg      <= queued_reg + {{(ETA_W - 15) {1'b0}}, accept_cost_reg} -
                         {{(ETA_W - 15) {1'b0}}, load_cost_reg};
      if (step_reg == 4'd2) left_reg <= {{(ETA_W - 15) {1'b0}}, block_limit_cost_reg};
      else if (step_reg == 4'd11) left_reg <= {{(ETA_W - 15) {1'b0}}, cap_cost};
      else if (stop) left_reg <= {ETA_W{1'b0}};
      else if (decide) left_reg <= left_reg - {{(ETA_W - 9) {1'b0}}, t_iter};
      eta_reg <= eta_sum[ETA_W] ? {ETA_W{1'b1}} : eta_sum[ETA_W-1:0];
    end
  end

  assign cap = cap_reg;
  assign capped = gov && (cap_reg < limit);
  assign stamp = stamp_reg;
  assign backstop_time = backstop_time_reg;
  assign duration = duration_reg;
  assign start_eta = eta_reg;

endmodule
