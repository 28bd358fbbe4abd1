// HARQ region check for URGENT jobs
//
// We keep the process base, a conflict bit and the HARQ4 block count of every
// job with UL-SCH that is in flight, and compare the base of the job in the
// calculator against one slot per cycle while its parameters are derived,
// adding up the HARQ4 blocks on the way. At the push an URGENT job that meets
// one of the three region rules is served without preemption, and the job's
// own entry is written.
`include "pud_defs.vh"

module pud_fe_region (
    input wire clk,
    input wire rst_n,

    // Job in the calculator
    input wire                   scan_start,
    input wire [`PUD_ADDR_W-1:0] scan_base,
    input wire                   urgent,
    input wire                   harq4,
    input wire [   `PUD_C_W-1:0] blocks,
    input wire                   has_ulsch,
    input wire                   push,
    input wire [`PUD_SLOT_W-1:0] push_slot,

    input wire [`PUD_PARK_BLOCKS_W-1:0] park_blocks,
    input wire                          slot_free_valid,
    input wire [       `PUD_SLOT_W-1:0] slot_free_slot,

    output wire served_urgent,
    output wire no_preempt
);

  localparam [`PUD_SLOT_W-1:0] LAST_SLOT = {`PUD_SLOT_W{1'b1}};
  localparam SUM_W = `PUD_C_W + `PUD_SLOT_W;

  // Jobs in flight ahead of the calculator
  reg  [ `PUD_SLOTS-1:0] in_flight_reg;
  reg  [ `PUD_SLOTS-1:0] conflict_reg;
  reg  [   `PUD_C_W-1:0] harq4_blocks_reg[0:`PUD_SLOTS-1];
  reg  [`PUD_ADDR_W-1:0] base_reg      [0:`PUD_SLOTS-1];

  // Scan of the job in the calculator
  reg                    scan_active_reg;
  reg  [`PUD_SLOT_W-1:0] scan_index_reg;
  reg  [`PUD_ADDR_W-1:0] job_base_reg;
  reg                    match_reg;
  reg                    conflict_any_reg;
  reg  [      SUM_W-1:0] harq4_sum_reg;

  wire                   scan_hit = in_flight_reg[scan_index_reg] &&
      (base_reg[scan_index_reg] == job_base_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_active_reg <= 1'b0;
      scan_index_reg  <= {`PUD_SLOT_W{1'b0}};
    end else if (scan_start) begin
      scan_active_reg <= 1'b1;
      scan_index_reg  <= {`PUD_SLOT_W{1'b0}};
    end else if (scan_active_reg) begin
      scan_active_reg <= scan_index_reg != LAST_SLOT;
      scan_index_reg  <= scan_index_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (scan_start) begin
      job_base_reg     <= scan_base;
      match_reg        <= 1'b0;
      conflict_any_reg <= 1'b0;
      harq4_sum_reg    <= {SUM_W{1'b0}};
    end else if (scan_active_reg) begin
      if (scan_hit) match_reg <= 1'b1;
      if (in_flight_reg[scan_index_reg]) begin
        if (conflict_reg[scan_index_reg]) conflict_any_reg <= 1'b1;
        harq4_sum_reg <= harq4_sum_reg + {{`PUD_SLOT_W{1'b0}}, harq4_blocks_reg[scan_index_reg]};
      end
    end
  end

  // Slot entries, written at the push and dropped with the completion record
  always @(posedge clk) begin
    if (!rst_n) begin
      in_flight_reg <= {`PUD_SLOTS{1'b0}};
    end else begin
      if (slot_free_valid) in_flight_reg[slot_free_slot] <= 1'b0;
      if (push) in_flight_reg[push_slot] <= has_ulsch;
    end
  end

  always @(posedge clk) begin
    if (push && has_ulsch) begin
      base_reg[push_slot]         <= job_base_reg;
      conflict_reg[push_slot]     <= match_reg;
      harq4_blocks_reg[push_slot] <= harq4 ? blocks : {`PUD_C_W{1'b0}};
    end
  end

  // Region rules. The HARQ4 blocks ahead must all fit in the park ring, so a
  // ring of 0 slots excludes any HARQ4 job.
  wire ring_short = harq4_sum_reg > {{(SUM_W - `PUD_PARK_BLOCKS_W) {1'b0}}, park_blocks};
  wire rule_hit = match_reg || conflict_any_reg || ring_short;

  assign no_preempt = urgent && has_ulsch && rule_hit;
  assign served_urgent = urgent && !no_preempt;

endmodule
