// Lane classifier of the UCI demultiplexer: one real class per lane, on the planned layout
module class_formal #(
    parameter LANES = 4
) (
    input wire        clk,
    input wire [ 2:0] cfg_per_re,
    input wire        cfg_two,
    input wire        cfg_small,
    input wire        cfg_part1,
    input wire        cfg_ulsch,
    input wire [47:0] cfg_plan,
    input wire        lane_ready
);

  localparam CNT_W = $clog2(LANES + 1);
  localparam RE_W = 4;
  localparam SYM_W = 6;

  reg        started = 1'b0;
  reg [ 2:0] per_re;
  reg        two;
  reg        ack_small;
  reg        part1;
  reg        ulsch;
  reg [47:0] plan;

  always @(posedge clk) begin
    started <= 1'b1;
    if (!started) begin
      per_re    <= cfg_per_re;
      two       <= cfg_two;
      ack_small <= cfg_small;
      part1     <= cfg_part1;
      ulsch     <= cfg_ulsch;
      plan      <= cfg_plan;
    end
  end

  always @* begin
    if (!started) assume (cfg_per_re >= 3'd1 && cfg_per_re <= 3'd3);
  end

  wire rst_n = started;

  // Symbol s: NRE 1 to 4 in plan[24 s +: 2], then counts and spacings of 0 to 3
  function [RE_W-1:0] plan_field;
    input [47:0] bits;
    input integer symbol;
    input integer index;
    begin
      plan_field = {{(RE_W - 2) {1'b0}}, bits[24*symbol+2*index+:2]};
    end
  endfunction

  function [SYM_W-1:0] plan_llrs;
    input [47:0] bits;
    input integer symbol;
    input [2:0] per;
    reg [SYM_W-1:0] nre;
    begin
      nre = {{(SYM_W - 2) {1'b0}}, bits[24*symbol+:2]} + 1'b1;
      plan_llrs = nre * {{(SYM_W - 3) {1'b0}}, per};
    end
  endfunction

  // Record queue heads
  reg        djob_taken = 1'b0;
  reg  [1:0] plans_taken = 2'd0;
  wire       djob_pop;
  wire       plan_pop;
  wire       plan_symbol = plans_taken[0];
  wire       plan_valid = started && (plans_taken == 2'd0 || (plans_taken == 2'd1 && two));

  always @(posedge clk) begin
    if (djob_pop) djob_taken <= 1'b1;
    if (plan_pop) plans_taken <= plans_taken + 1'b1;
  end

  // Planned layout, tracked beside the unit
  reg             symbol_reg = 1'b0;
  reg [SYM_W-1:0] left_reg = '0;
  reg             beats_done = 1'b0;
  wire            at_start = (left_reg == '0);
  wire [SYM_W-1:0] beat_left = at_start ? plan_llrs(plan, symbol_reg, per_re) : left_reg;
  wire [CNT_W-1:0] beat_cnt = (beat_left >= LANES) ? LANES : beat_left[CNT_W-1:0];
  wire            beat_sym_end = (beat_left <= LANES);
  wire            beat_job_end = beat_sym_end && (symbol_reg == two);
  reg             first_reg = 1'b1;

  wire [LANES-1:0] ack;
  wire [LANES-1:0] csi1;
  wire [LANES-1:0] csi2;
  wire [LANES-1:0] ulsch_lane;
  wire [LANES-1:0] zero;
  wire [3:0]       unused_last;
  wire [CNT_W-1:0] cnt;
  wire             sym_first;
  wire             job_first;
  wire             job_last;
  wire             lane_valid;
  wire             busy;

  pud_uci_class #(
      .LLR_LANES (LANES),
      .LANE_DEPTH(8),
      .SYM_W     (SYM_W),
      .RE_W      (RE_W),
      .TOTAL_W   (8)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .plan_valid      (plan_valid),
      .plan_pop        (plan_pop),
      .plan_nllr       (plan_llrs(plan, plan_symbol, per_re)),
      .plan_rsv_cnt    (plan_field(plan, plan_symbol, 1)),
      .plan_rsv_d      (plan_field(plan, plan_symbol, 2)),
      .plan_ack_cnt    (plan_field(plan, plan_symbol, 3)),
      .plan_ack_d      (plan_field(plan, plan_symbol, 4)),
      .plan_csi1_cnt   (plan_field(plan, plan_symbol, 5)),
      .plan_csi1_d     (plan_field(plan, plan_symbol, 6)),
      .plan_csi2_cnt   (plan_field(plan, plan_symbol, 7)),
      .plan_csi2_d     (plan_field(plan, plan_symbol, 8)),
      .plan_last       (plan_symbol == two),
      .djob_valid      (started && !djob_taken),
      .djob_pop        (djob_pop),
      .djob_llr_per_re ({3'd0, per_re}),
      .djob_part1      (part1),
      .djob_ulsch      (ulsch),
      .djob_ack_small  (ack_small),
      .djob_g_ack      (8'd0),
      .djob_g_csi1     (8'd0),
      .djob_g_csi2     (8'd0),
      .djob_g_ulsch    (8'd0),
      .m_lane_valid    (lane_valid),
      .m_lane_ready    (lane_ready),
      .m_lane_ack      (ack),
      .m_lane_csi1     (csi1),
      .m_lane_csi2     (csi2),
      .m_lane_ulsch    (ulsch_lane),
      .m_lane_zero     (zero),
      .m_lane_last     (unused_last),
      .m_lane_cnt      (cnt),
      .m_lane_sym_first(sym_first),
      .m_lane_job_first(job_first),
      .m_lane_job_last (job_last),
      .busy            (busy)
  );

  wire take = lane_valid && lane_ready;

  always @(posedge clk) begin
    if (take) begin
      left_reg <= beat_left - beat_cnt;
      first_reg <= 1'b0;
      if (beat_sym_end) symbol_reg <= 1'b1;
      if (beat_job_end) beats_done <= 1'b1;
    end
  end

  // Every planned lane has exactly one real class unless PART1 or ULSCH drops it
  reg     lanes_ok;
  reg [2:0] real_classes;
  integer k;
  always @* begin
    lanes_ok = 1'b1;
    for (k = 0; k < LANES; k = k + 1) begin
      real_classes = {2'd0, ack[k]} + csi1[k] + (csi2[k] && !zero[k]) + (ulsch_lane[k] && !zero[k]);
      if (k >= beat_cnt) begin
        if (ack[k] || csi1[k] || csi2[k] || ulsch_lane[k] || zero[k]) lanes_ok = 1'b0;
      end else begin
        if (real_classes > 3'd1) lanes_ok = 1'b0;
        if (!part1 && ulsch && real_classes != 3'd1) lanes_ok = 1'b0;
        if (zero[k] && !(ack[k] && ack_small)) lanes_ok = 1'b0;
        if (part1 && (csi2[k] || ulsch_lane[k])) lanes_ok = 1'b0;
        if (!ulsch && ulsch_lane[k]) lanes_ok = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (started) begin
      if (lane_valid) begin
        a_in_plan : assert (!beats_done);
        a_layout : assert (cnt == beat_cnt && sym_first == at_start && job_first == first_reg &&
                           job_last == beat_job_end);
        a_lanes : assert (lanes_ok);
      end
      if (beats_done) begin
        a_no_more : assert (!lane_valid);
      end
    end
  end

endmodule
