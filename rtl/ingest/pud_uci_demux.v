// UCI demultiplexer
//
// The classifier works out the class of every lane from the plan, ahead of
// the data. Each beat from the ingest waits in the beat queue for its lane
// classes, then every class takes its lanes packed from lane 0 into its own
// queue. Per-class credits, handed to the ingest, make sure that a committed
// beat always finds room, so HARQ-ACK never waits behind a stalled class.
`include "pud_defs.vh"

// The queue levels are not needed.
// verilator lint_off PINCONNECTEMPTY

module pud_uci_demux #(
    parameter LLR_LANES = `PUD_LLR_LANES,
    parameter CLASS_DEPTH = 8,
    parameter SYM_DEPTH = 16,
    parameter LANE_DEPTH = 16,
    parameter BEAT_LEAD = 1,
    parameter SYM_W = `PUD_SYM_LLR_W,
    parameter RE_W = `PUD_RE_W,
    parameter TOTAL_W = `PUD_E_W,
    parameter CNT_W = $clog2(LLR_LANES + 1)
) (
    input wire clk,
    input wire rst_n,

    // Plan records
    input  wire             s_plan_valid,
    output wire             s_plan_ready,
    input  wire [SYM_W-1:0] s_plan_nllr,
    input  wire [ RE_W-1:0] s_plan_rsv_cnt,
    input  wire [ RE_W-1:0] s_plan_rsv_d,
    input  wire [ RE_W-1:0] s_plan_ack_cnt,
    input  wire [ RE_W-1:0] s_plan_ack_d,
    input  wire [ RE_W-1:0] s_plan_csi1_cnt,
    input  wire [ RE_W-1:0] s_plan_csi1_d,
    input  wire [ RE_W-1:0] s_plan_csi2_cnt,
    input  wire [ RE_W-1:0] s_plan_csi2_d,
    input  wire             s_plan_last,

    // Job records
    input  wire               s_djob_valid,
    output wire               s_djob_ready,
    input  wire [        5:0] s_djob_llr_per_re,
    input  wire               s_djob_part1,
    input  wire               s_djob_ulsch,
    input  wire               s_djob_ack_small,
    input  wire [TOTAL_W-1:0] s_djob_g_ack,
    input  wire [TOTAL_W-1:0] s_djob_g_csi1,
    input  wire [TOTAL_W-1:0] s_djob_g_csi2,
    input  wire [TOTAL_W-1:0] s_djob_g_ulsch,

    // Beats from the ingest
    input  wire                            s_beat_valid,
    input  wire [LLR_LANES*`PUD_LLR_W-1:0] s_beat_data,
    input  wire [           LLR_LANES-1:0] s_beat_scr,
    input  wire [               CNT_W-1:0] s_beat_cnt,
    input  wire                            s_beat_sym_first,
    input  wire                            s_beat_job_first,
    input  wire                            s_beat_job_last,
    input  wire                            credit_take,
    output wire                            credit_ok,

    // HARQ-ACK
    output wire                            m_ack_valid,
    input  wire                            m_ack_ready,
    output wire [LLR_LANES*`PUD_LLR_W-1:0] m_ack_data,
    output wire [           LLR_LANES-1:0] m_ack_scr,
    output wire [               CNT_W-1:0] m_ack_cnt,
    output wire                            m_ack_last,

    // CSI part 1
    output wire                            m_csi1_valid,
    input  wire                            m_csi1_ready,
    output wire [LLR_LANES*`PUD_LLR_W-1:0] m_csi1_data,
    output wire [           LLR_LANES-1:0] m_csi1_scr,
    output wire [               CNT_W-1:0] m_csi1_cnt,
    output wire                            m_csi1_last,

    // CSI part 2
    output wire                            m_csi2_valid,
    input  wire                            m_csi2_ready,
    output wire [LLR_LANES*`PUD_LLR_W-1:0] m_csi2_data,
    output wire [           LLR_LANES-1:0] m_csi2_scr,
    output wire [               CNT_W-1:0] m_csi2_cnt,
    output wire                            m_csi2_last,

    // UL-SCH
    output wire                            m_ulsch_valid,
    input  wire                            m_ulsch_ready,
    output wire [LLR_LANES*`PUD_LLR_W-1:0] m_ulsch_data,
    output wire [               CNT_W-1:0] m_ulsch_cnt,
    output wire                            m_ulsch_last,

    // verilator lint_off UNUSEDSIGNAL
    // The unit drains the same way during quiesce.
    input  wire quiesce,
    // verilator lint_on UNUSEDSIGNAL
    output wire idle
);

  localparam L = LLR_LANES;
  localparam DJOB_DEPTH = 4;
  localparam PLAN_W = SYM_W + 8 * RE_W + 1;
  localparam DJOB_W = 6 + 3 + 4 * TOTAL_W;

  // Plan and job queues. The plan queue's ready comes from a register that
  // follows the queue level a cycle ahead, because it gates the planner's
  // symbol step and every write behind it. The queue's own ready is only
  // watched by the checker.
  localparam PLAN_LEVEL_W = $clog2(SYM_DEPTH + 1);
  localparam [PLAN_LEVEL_W-1:0] PLAN_FULL = SYM_DEPTH[PLAN_LEVEL_W-1:0];

  // verilator lint_off UNUSEDSIGNAL
  wire                    plan_push_ready;
  // verilator lint_on UNUSEDSIGNAL
  wire [PLAN_LEVEL_W-1:0] plan_level;
  reg                     plan_room_reg;
  wire                    plan_valid;
  wire                    plan_pop;
  wire [      PLAN_W-1:0] plan_head;
  wire                    djob_valid;
  wire                    djob_pop;
  wire [      DJOB_W-1:0] djob_head;

  pud_fifo #(
      .WIDTH(PLAN_W),
      .DEPTH(SYM_DEPTH)
  ) u_plan_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_plan_valid),
      .s_ready(plan_push_ready),
      .s_data({
        s_plan_last,
        s_plan_csi2_d,
        s_plan_csi2_cnt,
        s_plan_csi1_d,
        s_plan_csi1_cnt,
        s_plan_ack_d,
        s_plan_ack_cnt,
        s_plan_rsv_d,
        s_plan_rsv_cnt,
        s_plan_nllr
      }),
      .m_valid(plan_valid),
      .m_ready(plan_pop),
      .m_data(plan_head),
      .level(plan_level)
  );

  wire plan_push = s_plan_valid && s_plan_ready;
  wire plan_taken = plan_valid && plan_pop;
  wire [PLAN_LEVEL_W-1:0] plan_level_next = plan_level + {{(PLAN_LEVEL_W - 1) {1'b0}}, plan_push}
      - {{(PLAN_LEVEL_W - 1) {1'b0}}, plan_taken};

  always @(posedge clk) begin
    if (!rst_n) plan_room_reg <= 1'b1;
    else plan_room_reg <= (plan_level_next != PLAN_FULL);
  end

  assign s_plan_ready = rst_n && plan_room_reg;

  pud_fifo #(
      .WIDTH(DJOB_W),
      .DEPTH(DJOB_DEPTH)
  ) u_djob_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_djob_valid),
      .s_ready(s_djob_ready),
      .s_data({
        s_djob_g_ulsch,
        s_djob_g_csi2,
        s_djob_g_csi1,
        s_djob_g_ack,
        s_djob_ack_small,
        s_djob_ulsch,
        s_djob_part1,
        s_djob_llr_per_re
      }),
      .m_valid(djob_valid),
      .m_ready(djob_pop),
      .m_data(djob_head),
      .level()
  );

  // Lane classifier
  wire             lane_valid;
  wire             lane_pop;
  wire [    L-1:0] lane_ack;
  wire [    L-1:0] lane_csi1;
  wire [    L-1:0] lane_csi2;
  wire [    L-1:0] lane_ulsch;
  wire [    L-1:0] lane_zero;
  wire [      3:0] lane_last;
  wire [CNT_W-1:0] lane_cnt;
  wire             lane_sym_first;
  wire             lane_job_first;
  wire             lane_job_last;
  wire             lane_made;
  wire             route_idle;
  wire             class_busy;

  pud_uci_class #(
      .LLR_LANES (L),
      .LANE_DEPTH(LANE_DEPTH),
      .SYM_W     (SYM_W),
      .RE_W      (RE_W),
      .TOTAL_W   (TOTAL_W)
  ) u_class (
      .clk             (clk),
      .rst_n           (rst_n),
      .plan_valid      (plan_valid),
      .plan_pop        (plan_pop),
      .plan_nllr       (plan_head[0+:SYM_W]),
      .plan_rsv_cnt    (plan_head[SYM_W+0*RE_W+:RE_W]),
      .plan_rsv_d      (plan_head[SYM_W+1*RE_W+:RE_W]),
      .plan_ack_cnt    (plan_head[SYM_W+2*RE_W+:RE_W]),
      .plan_ack_d      (plan_head[SYM_W+3*RE_W+:RE_W]),
      .plan_csi1_cnt   (plan_head[SYM_W+4*RE_W+:RE_W]),
      .plan_csi1_d     (plan_head[SYM_W+5*RE_W+:RE_W]),
      .plan_csi2_cnt   (plan_head[SYM_W+6*RE_W+:RE_W]),
      .plan_csi2_d     (plan_head[SYM_W+7*RE_W+:RE_W]),
      .plan_last       (plan_head[PLAN_W-1]),
      .djob_valid      (djob_valid),
      .djob_pop        (djob_pop),
      .djob_llr_per_re (djob_head[5:0]),
      .djob_part1      (djob_head[6]),
      .djob_ulsch      (djob_head[7]),
      .djob_ack_small  (djob_head[8]),
      .djob_g_ack      (djob_head[9+0*TOTAL_W+:TOTAL_W]),
      .djob_g_csi1     (djob_head[9+1*TOTAL_W+:TOTAL_W]),
      .djob_g_csi2     (djob_head[9+2*TOTAL_W+:TOTAL_W]),
      .djob_g_ulsch    (djob_head[9+3*TOTAL_W+:TOTAL_W]),
      .m_lane_valid    (lane_valid),
      .m_lane_ready    (lane_pop),
      .m_lane_ack      (lane_ack),
      .m_lane_csi1     (lane_csi1),
      .m_lane_csi2     (lane_csi2),
      .m_lane_ulsch    (lane_ulsch),
      .m_lane_zero     (lane_zero),
      .m_lane_last     (lane_last),
      .m_lane_cnt      (lane_cnt),
      .m_lane_sym_first(lane_sym_first),
      .m_lane_job_first(lane_job_first),
      .m_lane_job_last (lane_job_last),
      .lane_made       (lane_made),
      .busy            (class_busy)
  );

  wire route_credit_ok;

  pud_uci_route #(
      .LLR_LANES  (L),
      .CLASS_DEPTH(CLASS_DEPTH)
  ) u_route (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_beat_valid    (s_beat_valid),
      .s_beat_data     (s_beat_data),
      .s_beat_scr      (s_beat_scr),
      .s_beat_cnt      (s_beat_cnt),
      .s_beat_sym_first(s_beat_sym_first),
      .s_beat_job_first(s_beat_job_first),
      .s_beat_job_last (s_beat_job_last),
      .credit_take     (credit_take),
      .credit_ok       (route_credit_ok),
      .lane_valid      (lane_valid),
      .lane_pop        (lane_pop),
      .lane_ack        (lane_ack),
      .lane_csi1       (lane_csi1),
      .lane_csi2       (lane_csi2),
      .lane_ulsch      (lane_ulsch),
      .lane_zero       (lane_zero),
      .lane_last       (lane_last),
      .lane_cnt        (lane_cnt),
      .lane_sym_first  (lane_sym_first),
      .lane_job_first  (lane_job_first),
      .lane_job_last   (lane_job_last),
      .m_ack_valid     (m_ack_valid),
      .m_ack_ready     (m_ack_ready),
      .m_ack_data      (m_ack_data),
      .m_ack_scr       (m_ack_scr),
      .m_ack_cnt       (m_ack_cnt),
      .m_ack_last      (m_ack_last),
      .m_csi1_valid    (m_csi1_valid),
      .m_csi1_ready    (m_csi1_ready),
      .m_csi1_data     (m_csi1_data),
      .m_csi1_scr      (m_csi1_scr),
      .m_csi1_cnt      (m_csi1_cnt),
      .m_csi1_last     (m_csi1_last),
      .m_csi2_valid    (m_csi2_valid),
      .m_csi2_ready    (m_csi2_ready),
      .m_csi2_data     (m_csi2_data),
      .m_csi2_scr      (m_csi2_scr),
      .m_csi2_cnt      (m_csi2_cnt),
      .m_csi2_last     (m_csi2_last),
      .m_ulsch_valid   (m_ulsch_valid),
      .m_ulsch_ready   (m_ulsch_ready),
      .m_ulsch_data    (m_ulsch_data),
      .m_ulsch_cnt     (m_ulsch_cnt),
      .m_ulsch_last    (m_ulsch_last),
      .idle            (route_idle)
  );

  // Beat pacing
  // At one LLR per RE the classifier makes a lane entry every second cycle,
  // and with the class credits alone the ingest would fill the beat queue, so
  // every HARQ-ACK beat would wait behind seven others. We let the ingest
  // commit a beat only while it is at most BEAT_LEAD beats ahead of the lane
  // entries made. The allowance stays within LANE_DEPTH + BEAT_LEAD, because
  // the classifier keeps no more than LANE_DEPTH entries unpaired.
  localparam ALLOW_W = $clog2(LANE_DEPTH + BEAT_LEAD + 1);
  localparam [ALLOW_W-1:0] ALLOW_START = BEAT_LEAD[ALLOW_W-1:0];

  reg [ALLOW_W-1:0] allow_reg;

  always @(posedge clk) begin
    if (!rst_n) allow_reg <= ALLOW_START;
    else
      allow_reg <= allow_reg + {{(ALLOW_W - 1) {1'b0}}, lane_made}
        - {{(ALLOW_W - 1) {1'b0}}, credit_take};
  end

  assign credit_ok = route_credit_ok && (allow_reg != {ALLOW_W{1'b0}});

  assign idle = !class_busy && !plan_valid && !djob_valid && !lane_valid && route_idle;

endmodule
