// Ingest planner
//
// Reads each job's ijob record and symbol records ahead of the LLR stream.
// Every symbol gets its Gold sequence start offset sent to the jump-ahead
// pipeline, its length queued for the streamer and its plan forwarded to the
// demultiplexer. After the job's last symbol the class totals are formed in
// two cycles, and then the job records go out to the streamer and the
// demultiplexer together.
`include "pud_defs.vh"

module pud_ingest_plan #(
    parameter OFFSET_W = 21
) (
    input wire clk,
    input wire rst_n,

    // Front end records
    input  wire                   s_ijob_valid,
    output wire                   s_ijob_ready,
    // verilator lint_off UNUSEDSIGNAL
    // Tag, modulation, layer and length fields serve the other consumers.
    input  wire [`PUD_IJOB_W-1:0] s_ijob_data,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                   s_srec_valid,
    output wire                   s_srec_ready,
    // verilator lint_off UNUSEDSIGNAL
    // HOP and DMRS need no routing of their own.
    input  wire [`PUD_SREC_W-1:0] s_srec_data,
    // verilator lint_on UNUSEDSIGNAL

    // Jump-ahead request
    output wire                jump_valid,
    output wire [OFFSET_W-1:0] jump_offset,
    output wire [        30:0] jump_x2,

    // Symbol queue of the streamer
    output wire                      m_sym_valid,
    input  wire                      m_sym_ready,
    output wire [`PUD_SYM_LLR_W-1:0] m_sym_nllr,
    output wire                      m_sym_last,

    // Job queue of the streamer
    output wire                   m_job_valid,
    input  wire                   m_job_ready,
    output wire [`PUD_SLOT_W-1:0] m_job_slot,
    output wire                   m_job_drain,
    output wire                   m_job_bypass,

    // Plan records to the demultiplexer
    output wire                      m_plan_valid,
    input  wire                      m_plan_ready,
    output wire [`PUD_SYM_LLR_W-1:0] m_plan_nllr,
    output wire [     `PUD_RE_W-1:0] m_plan_rsv_cnt,
    output wire [     `PUD_RE_W-1:0] m_plan_rsv_d,
    output wire [     `PUD_RE_W-1:0] m_plan_ack_cnt,
    output wire [     `PUD_RE_W-1:0] m_plan_ack_d,
    output wire [     `PUD_RE_W-1:0] m_plan_csi1_cnt,
    output wire [     `PUD_RE_W-1:0] m_plan_csi1_d,
    output wire [     `PUD_RE_W-1:0] m_plan_csi2_cnt,
    output wire [     `PUD_RE_W-1:0] m_plan_csi2_d,
    output wire                      m_plan_last,

    // Job records to the demultiplexer
    output wire                m_djob_valid,
    input  wire                m_djob_ready,
    output wire [         5:0] m_djob_llr_per_re,
    output wire                m_djob_part1,
    output wire                m_djob_ulsch,
    output wire                m_djob_ack_small,
    output wire [`PUD_E_W-1:0] m_djob_g_ack,
    output wire [`PUD_E_W-1:0] m_djob_g_csi1,
    output wire [`PUD_E_W-1:0] m_djob_g_csi2,
    output wire [`PUD_E_W-1:0] m_djob_g_ulsch,

    output wire busy
);

  localparam [OFFSET_W-1:0] GOLD_NC = 1600;
  localparam SUM_W = 16;
  localparam PART_W = SUM_W + 3;
  localparam HIGH_W = `PUD_E_W - 3;

  // Class total steps
  localparam [1:0] TOTALS_PART = 2'd0;
  localparam [1:0] TOTALS_SUM = 2'd1;
  localparam [1:0] TOTALS_DONE = 2'd2;

  reg                       active_reg;
  reg                       final_reg;
  reg  [               1:0] totals_state_reg;
  reg  [   `PUD_SLOT_W-1:0] slot_reg;
  reg                       bypass_reg;
  reg                       part1_reg;
  reg                       ulsch_reg;
  reg                       small_reg;
  reg  [               5:0] llr_per_re_reg;
  reg  [              30:0] cinit_reg;
  reg  [      OFFSET_W-1:0] offset_reg;
  reg  [         SUM_W-1:0] ack_sum_reg;
  reg  [         SUM_W-1:0] csi1_sum_reg;
  reg  [         SUM_W-1:0] csi2_sum_reg;
  reg  [         SUM_W-1:0] ulsch_sum_reg;

  // Record fields
  wire                      ijob_drain = s_ijob_data[`PUD_IJOB_DRAIN];
  wire [`PUD_SYM_LLR_W-1:0] srec_nllr = s_srec_data[`PUD_SREC_NLLR];
  wire [     `PUD_RE_W-1:0] srec_nre = s_srec_data[`PUD_SREC_NRE];
  wire [     `PUD_RE_W-1:0] srec_ack_cnt = s_srec_data[`PUD_SREC_ACK_CNT];
  wire [     `PUD_RE_W-1:0] srec_csi1_cnt = s_srec_data[`PUD_SREC_CSI1_CNT];
  wire [     `PUD_RE_W-1:0] srec_csi2_cnt = s_srec_data[`PUD_SREC_CSI2_CNT];
  wire                      srec_last = s_srec_data[`PUD_SREC_LAST];

  // Handshakes
  assign s_ijob_ready = rst_n && !active_reg && !final_reg && m_job_ready;
  assign s_srec_ready = rst_n && active_reg && m_sym_ready && m_plan_ready;

  wire take_ijob = s_ijob_valid && s_ijob_ready;
  wire take_srec = s_srec_valid && s_srec_ready;
  wire push_final = rst_n && final_reg && (totals_state_reg == TOTALS_DONE) && m_job_ready && m_djob_ready;

  // UL-SCH REs of the symbol
  wire [`PUD_RE_W-1:0] ack_in_data = small_reg ? {`PUD_RE_W{1'b0}} : srec_ack_cnt;
  wire [`PUD_RE_W-1:0] ulsch_res = srec_nre - srec_csi1_cnt - srec_csi2_cnt - ack_in_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      final_reg  <= 1'b0;
    end else begin
      if (take_ijob && !ijob_drain) active_reg <= 1'b1;
      else if (take_srec && srec_last) active_reg <= 1'b0;

      if (take_srec && srec_last) final_reg <= 1'b1;
      else if (push_final) final_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (take_ijob) begin
      slot_reg       <= s_ijob_data[`PUD_IJOB_SLOT];
      bypass_reg     <= s_ijob_data[`PUD_IJOB_BYPASS];
      part1_reg      <= s_ijob_data[`PUD_IJOB_PART1];
      ulsch_reg      <= s_ijob_data[`PUD_IJOB_ULSCH];
      small_reg      <= s_ijob_data[`PUD_IJOB_ACK_SMALL];
      llr_per_re_reg <= s_ijob_data[`PUD_IJOB_LLR_PER_RE];
      cinit_reg      <= s_ijob_data[`PUD_IJOB_CINIT];
      offset_reg     <= GOLD_NC;
      ack_sum_reg    <= {SUM_W{1'b0}};
      csi1_sum_reg   <= {SUM_W{1'b0}};
      csi2_sum_reg   <= {SUM_W{1'b0}};
      ulsch_sum_reg  <= {SUM_W{1'b0}};
    end else if (take_srec) begin
      offset_reg    <= offset_reg + {{(OFFSET_W - `PUD_SYM_LLR_W) {1'b0}}, srec_nllr};
      ack_sum_reg   <= ack_sum_reg + {{(SUM_W - `PUD_RE_W) {1'b0}}, srec_ack_cnt};
      csi1_sum_reg  <= csi1_sum_reg + {{(SUM_W - `PUD_RE_W) {1'b0}}, srec_csi1_cnt};
      csi2_sum_reg  <= csi2_sum_reg + {{(SUM_W - `PUD_RE_W) {1'b0}}, srec_csi2_cnt};
      ulsch_sum_reg <= ulsch_sum_reg + {{(SUM_W - `PUD_RE_W) {1'b0}}, ulsch_res};
    end
  end

  // Symbol outputs
  assign jump_valid = take_srec;
  assign jump_offset = offset_reg;
  assign jump_x2 = cinit_reg;

  assign m_sym_valid = take_srec;
  assign m_sym_nllr = srec_nllr;
  assign m_sym_last = srec_last;

  assign m_plan_valid = take_srec;
  assign m_plan_nllr = srec_nllr;
  assign m_plan_rsv_cnt = s_srec_data[`PUD_SREC_RSV_CNT];
  assign m_plan_rsv_d = s_srec_data[`PUD_SREC_RSV_D];
  assign m_plan_ack_cnt = srec_ack_cnt;
  assign m_plan_ack_d = s_srec_data[`PUD_SREC_ACK_D];
  assign m_plan_csi1_cnt = srec_csi1_cnt;
  assign m_plan_csi1_d = s_srec_data[`PUD_SREC_CSI1_D];
  assign m_plan_csi2_cnt = srec_csi2_cnt;
  assign m_plan_csi2_d = s_srec_data[`PUD_SREC_CSI2_D];
  assign m_plan_last = srec_last;

  // Job outputs, a drained job straight from its ijob record
  wire drain_push = take_ijob && ijob_drain;

  assign m_job_valid  = drain_push || push_final;
  assign m_job_slot   = drain_push ? s_ijob_data[`PUD_IJOB_SLOT] : slot_reg;
  assign m_job_drain  = drain_push;
  assign m_job_bypass = drain_push ? 1'b0 : bypass_reg;

  // Class totals, two cycles after the last symbol: the products by the low
  // and high halves of LLR_PER_RE, then their sum. The split keeps each step
  // short, because the per-RE factor fans out to all four classes.

  wire [         2:0] per_re_low = llr_per_re_reg[2:0];
  wire [         2:0] per_re_high = llr_per_re_reg[5:3];
  reg  [  PART_W-1:0] ack_low_reg;
  reg  [  HIGH_W-1:0] ack_high_reg;
  reg  [  PART_W-1:0] csi1_low_reg;
  reg  [  HIGH_W-1:0] csi1_high_reg;
  reg  [  PART_W-1:0] csi2_low_reg;
  reg  [  HIGH_W-1:0] csi2_high_reg;
  reg  [  PART_W-1:0] ulsch_low_reg;
  reg  [  HIGH_W-1:0] ulsch_high_reg;
  reg  [`PUD_E_W-1:0] ack_total_reg;
  reg  [`PUD_E_W-1:0] csi1_total_reg;
  reg  [`PUD_E_W-1:0] csi2_total_reg;
  reg  [`PUD_E_W-1:0] ulsch_total_reg;

  function [`PUD_E_W-1:0] total_of;
    input [PART_W-1:0] low;
    input [HIGH_W-1:0] high;
    begin
      total_of = {{(`PUD_E_W - PART_W) {1'b0}}, low} + {high, 3'd0};
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) totals_state_reg <= TOTALS_PART;
    else if (push_final) totals_state_reg <= TOTALS_PART;
    else if (final_reg && totals_state_reg != TOTALS_DONE)
      totals_state_reg <= totals_state_reg + 2'd1;
  end

  always @(posedge clk) begin
    if (final_reg && totals_state_reg == TOTALS_PART) begin
      ack_low_reg    <= {{(PART_W - 3) {1'b0}}, per_re_low} * {3'd0, ack_sum_reg};
      ack_high_reg   <= {{(HIGH_W - 3) {1'b0}}, per_re_high} * {2'd0, ack_sum_reg};
      csi1_low_reg   <= {{(PART_W - 3) {1'b0}}, per_re_low} * {3'd0, csi1_sum_reg};
      csi1_high_reg  <= {{(HIGH_W - 3) {1'b0}}, per_re_high} * {2'd0, csi1_sum_reg};
      csi2_low_reg   <= {{(PART_W - 3) {1'b0}}, per_re_low} * {3'd0, csi2_sum_reg};
      csi2_high_reg  <= {{(HIGH_W - 3) {1'b0}}, per_re_high} * {2'd0, csi2_sum_reg};
      ulsch_low_reg  <= {{(PART_W - 3) {1'b0}}, per_re_low} * {3'd0, ulsch_sum_reg};
      ulsch_high_reg <= {{(HIGH_W - 3) {1'b0}}, per_re_high} * {2'd0, ulsch_sum_reg};
    end
    if (final_reg && totals_state_reg == TOTALS_SUM) begin
      ack_total_reg   <= total_of(ack_low_reg, ack_high_reg);
      csi1_total_reg  <= total_of(csi1_low_reg, csi1_high_reg);
      csi2_total_reg  <= total_of(csi2_low_reg, csi2_high_reg);
      ulsch_total_reg <= total_of(ulsch_low_reg, ulsch_high_reg);
    end
  end

  assign m_djob_valid = push_final;
  assign m_djob_llr_per_re = llr_per_re_reg;
  assign m_djob_part1 = part1_reg;
  assign m_djob_ulsch = ulsch_reg;
  assign m_djob_ack_small = small_reg;
  assign m_djob_g_ack = ack_total_reg;
  assign m_djob_g_csi1 = csi1_total_reg;
  assign m_djob_g_csi2 = part1_reg ? {`PUD_E_W{1'b0}} : csi2_total_reg;
  assign m_djob_g_ulsch = (part1_reg || !ulsch_reg) ? {`PUD_E_W{1'b0}} : ulsch_total_reg;

  assign busy = active_reg || final_reg;

endmodule
