// Code block scheduler
//
// We hand each block command to an engine once that engine has taken every
// line of its earlier blocks, preferring the engine with fewer blocks in
// flight, or for a governed block the engine that reports the earliest start,
// and steer the block's lines from the HARQ manager to it. A retire
// queue in the order sent then pulls each decoded block from the engine that
// holds it, so blocks leave in order even when engines finish out of order.
// Soft packets have an order queue of their own, so the soft stream follows
// retire order without ever holding the retirement of a block. Commands come
// through pud_cb_decide, which parks blocks for URGENT jobs and interleaves
// resumed blocks.
`include "pud_defs.vh"

module pud_cb_sched #(
    parameter ENGINES = `PUD_ENGINES,
    parameter RETIRE_DEPTH = 8,
    parameter SOFT_DEPTH = 16
) (
    input wire clk,
    input wire rst_n,
    input wire quiesce,

    // Block commands from the front end
    input  wire                   s_ecmd_valid,
    output wire                   s_ecmd_ready,
    input  wire [`PUD_XCMD_W-1:0] s_ecmd_data,

    // Combined lines from the HARQ manager
    input  wire                   s_ld_valid,
    output wire                   s_ld_ready,
    input  wire [`PUD_LINE_W-1:0] s_ld_data,
    input  wire                   s_ld_last,

    // Engines
    output wire [            ENGINES-1:0] m_cmd_valid,
    input  wire [            ENGINES-1:0] m_cmd_ready,
    output wire [        `PUD_ECMD_W-1:0] m_cmd_data,
    output wire [            ENGINES-1:0] m_ld_valid,
    input  wire [            ENGINES-1:0] m_ld_ready,
    output wire [        `PUD_LINE_W-1:0] m_ld_data,
    output wire                           m_ld_last,
    input  wire [            ENGINES-1:0] s_dec_valid,
    output wire [            ENGINES-1:0] s_dec_ready,
    input  wire [ ENGINES*`PUD_DEC_W-1:0] s_dec_data,
    input  wire [            ENGINES-1:0] s_dec_last,
    input  wire [ENGINES*`PUD_DHDR_W-1:0] s_dec_hdr,

    // Soft packets of the engines
    input  wire [            ENGINES-1:0] s_soft_valid,
    output wire [            ENGINES-1:0] s_soft_ready,
    input  wire [ENGINES*`PUD_LINE_W-1:0] s_soft_data,
    input  wire [            ENGINES-1:0] s_soft_last,
    input  wire [ENGINES*`PUD_SHDR_W-1:0] s_soft_hdr,

    // Soft output stream
    output wire                        m_axis_soft_tvalid,
    input  wire                        m_axis_soft_tready,
    output wire [     `PUD_LINE_W-1:0] m_axis_soft_tdata,
    output wire [`PUD_SOFT_USER_W-1:0] m_axis_soft_tuser,
    output wire                        m_axis_soft_tlast,

    // Soft packets sent
    output wire                   soft_done_valid,
    output wire [`PUD_SLOT_W-1:0] soft_done_slot,
    output wire                   soft_sent,

    // Decoded blocks in order
    output wire                   m_dec_valid,
    input  wire                   m_dec_ready,
    output wire [ `PUD_DEC_W-1:0] m_dec_data,
    output wire                   m_dec_last,
    output wire [`PUD_DHDR_W-1:0] m_dec_hdr,

    // Block retired
    output wire                   blk_valid,
    output wire [`PUD_ITER_W-1:0] blk_iters,
    output wire                   blk_early,
    output wire                   blk_deadline,
    output wire                   blk_capped,

    // Governor
    input wire [ENGINES*`PUD_ETA_W-1:0] eng_start_eta,

    // Preemption
    input  wire                          urgent_valid,
    input  wire [`PUD_PARK_BLOCKS_W-1:0] park_blocks,
    input  wire                          s_rcmd_valid,
    output wire                          s_rcmd_ready,
    input  wire [       `PUD_XCMD_W-1:0] s_rcmd_data,
    output wire                          m_pbit_valid,
    input  wire                          m_pbit_ready,
    output wire                          m_pbit_park,
    output wire                          m_lord_valid,
    input  wire                          m_lord_ready,
    output wire                          m_lord_resume,
    output wire                          park_valid,
    output wire [       `PUD_SLOT_W-1:0] park_slot,
    output wire [          `PUD_C_W-1:0] park_cb,
    output wire                          resume_valid,
    output wire                          urgent_pending,
    input  wire                          resume_hold,
    output wire                          m_dec_tid,

    output wire idle
);

  localparam ENGINE_W = (ENGINES > 1) ? $clog2(ENGINES) : 1;
  localparam ROUTE_W = ENGINE_W + 1;
  localparam RETIRE_W = ENGINE_W + 1;
  localparam COUNT_W = $clog2(RETIRE_DEPTH + 1);
  localparam OUT_W = `PUD_DEC_W + 1 + `PUD_DHDR_W + 1;
  localparam PAD = 1 << ENGINE_W;

  // Engine-indexed inputs padded to a power of two, so no select runs past the end
  wire [            PAD-1:0] ld_ready_pad;
  wire [            PAD-1:0] dec_valid_pad;
  wire [            PAD-1:0] dec_last_pad;
  wire [ PAD*`PUD_DEC_W-1:0] dec_data_pad;
  wire [PAD*`PUD_DHDR_W-1:0] dec_hdr_pad;
  wire [ PAD*`PUD_ETA_W-1:0] eta_pad;
  wire [            PAD-1:0] soft_valid_pad;
  wire [            PAD-1:0] soft_last_pad;
  wire [PAD*`PUD_LINE_W-1:0] soft_data_pad;
  wire [PAD*`PUD_SHDR_W-1:0] soft_hdr_pad;

  genvar pad;
  generate
    for (pad = 0; pad < PAD; pad = pad + 1) begin : g_pad
      if (pad < ENGINES) begin : g_engine
        assign ld_ready_pad[pad] = m_ld_ready[pad];
        assign dec_valid_pad[pad] = s_dec_valid[pad];
        assign dec_last_pad[pad] = s_dec_last[pad];
        assign dec_data_pad[pad*`PUD_DEC_W+:`PUD_DEC_W] = s_dec_data[pad*`PUD_DEC_W+:`PUD_DEC_W];
        assign dec_hdr_pad[pad*`PUD_DHDR_W+:`PUD_DHDR_W] = s_dec_hdr[pad*`PUD_DHDR_W+:`PUD_DHDR_W];
        assign eta_pad[pad*`PUD_ETA_W+:`PUD_ETA_W] = eng_start_eta[pad*`PUD_ETA_W+:`PUD_ETA_W];
        assign soft_valid_pad[pad] = s_soft_valid[pad];
        assign soft_last_pad[pad] = s_soft_last[pad];
        assign soft_data_pad[pad*`PUD_LINE_W+:`PUD_LINE_W] = s_soft_data[pad*`PUD_LINE_W+:`PUD_LINE_W];
        assign soft_hdr_pad[pad*`PUD_SHDR_W+:`PUD_SHDR_W] = s_soft_hdr[pad*`PUD_SHDR_W+:`PUD_SHDR_W];
      end else begin : g_none
        assign ld_ready_pad[pad] = 1'b0;
        assign dec_valid_pad[pad] = 1'b0;
        assign dec_last_pad[pad] = 1'b0;
        assign dec_data_pad[pad*`PUD_DEC_W+:`PUD_DEC_W] = {`PUD_DEC_W{1'b0}};
        assign dec_hdr_pad[pad*`PUD_DHDR_W+:`PUD_DHDR_W] = {`PUD_DHDR_W{1'b0}};
        assign eta_pad[pad*`PUD_ETA_W+:`PUD_ETA_W] = {`PUD_ETA_W{1'b1}};
        assign soft_valid_pad[pad] = 1'b0;
        assign soft_last_pad[pad] = 1'b0;
        assign soft_data_pad[pad*`PUD_LINE_W+:`PUD_LINE_W] = {`PUD_LINE_W{1'b0}};
        assign soft_hdr_pad[pad*`PUD_SHDR_W+:`PUD_SHDR_W] = {`PUD_SHDR_W{1'b0}};
      end
    end
  endgenerate

  // Blocks per engine whose lines are still to come, and blocks not yet retired
  reg  [               ENGINES-1:0] lines_owed_reg;
  reg  [               COUNT_W-1:0] in_flight_reg    [0:ENGINES-1];

  wire                              route_ready;
  wire                              route_valid;
  wire [               ROUTE_W-1:0] route_head;
  wire                              retire_ready;
  wire                              retire_valid;
  wire [              ENGINE_W-1:0] retire_head;
  wire                              retire_tid;
  wire [$clog2(RETIRE_DEPTH+1)-1:0] retire_level;
  wire [                       2:0] route_level;
  wire [                   PAD-1:0] lines_owed_pad;
  wire                              route_pop;
  wire                              retire_pop;
  wire                              soft_order_ready;
  wire                              soft_order_valid;
  wire [              ENGINE_W-1:0] soft_order_head;
  wire [              ENGINE_W-1:0] soft_head;
  wire [  $clog2(SOFT_DEPTH+1)-1:0] soft_level;
  wire                              soft_pop;

  generate
    if (PAD > ENGINES) begin : g_owed_pad
      assign lines_owed_pad = {{(PAD - ENGINES) {1'b0}}, lines_owed_reg};
    end else begin : g_owed
      assign lines_owed_pad = lines_owed_reg;
    end
  endgenerate

  // Engine choice. The engines are first ordered pair by pair from
  // registers and the reported starts, and the readies, which come late from
  // the engines, only mask that order. An engine wins if it is a candidate
  // and goes before every other candidate.
  reg     [ENGINES*ENGINES-1:0] pick_before;
  reg     [ENGINES*ENGINES-1:0] gov_before;
  reg     [ `PUD_ETA_W-1:0] candidate_eta;
  reg     [ `PUD_ETA_W-1:0] other_eta;
  integer                   candidate;
  integer                   other;
  integer                   engine;

  always @(*) begin
    pick_before   = {ENGINES * ENGINES{1'b0}};
    gov_before    = {ENGINES * ENGINES{1'b0}};
    candidate_eta = {`PUD_ETA_W{1'b0}};
    other_eta     = {`PUD_ETA_W{1'b0}};
    for (candidate = 0; candidate < ENGINES; candidate = candidate + 1) begin
      for (other = 0; other < ENGINES; other = other + 1) begin
        candidate_eta = eta_pad[candidate*`PUD_ETA_W+:`PUD_ETA_W];
        other_eta = eta_pad[other*`PUD_ETA_W+:`PUD_ETA_W];
        pick_before[candidate*ENGINES+other] = in_flight_reg[candidate] < in_flight_reg[other] ||
            (in_flight_reg[candidate] == in_flight_reg[other] && candidate < other);
        gov_before[candidate*ENGINES+other] = candidate_eta < other_eta ||
            (candidate_eta == other_eta && pick_before[candidate*ENGINES+other]);
      end
    end
  end

  // Least loaded engine that owes no lines, and for a governed block the
  // earliest start among the engines with command room
  reg [ENGINE_W-1:0] pick;
  reg                pick_ok;
  reg                pick_wins;
  reg [ENGINE_W-1:0] gov_pick;
  reg                gov_seen;
  reg                gov_wins;

  always @(*) begin
    pick     = {ENGINE_W{1'b0}};
    pick_ok  = 1'b0;
    gov_pick = {ENGINE_W{1'b0}};
    gov_seen = 1'b0;
    for (candidate = 0; candidate < ENGINES; candidate = candidate + 1) begin
      pick_wins = !lines_owed_reg[candidate] && m_cmd_ready[candidate];
      gov_wins  = m_cmd_ready[candidate];
      for (other = 0; other < ENGINES; other = other + 1) begin
        if (other != candidate) begin
          if (!lines_owed_reg[other] && m_cmd_ready[other] && !pick_before[candidate*ENGINES+other]) begin
            pick_wins = 1'b0;
          end
          if (m_cmd_ready[other] && !gov_before[candidate*ENGINES+other]) begin
            gov_wins = 1'b0;
          end
        end
      end
      if (pick_wins) begin
        pick    = pick | candidate[ENGINE_W-1:0];
        pick_ok = 1'b1;
      end
      if (gov_wins) begin
        gov_pick   = gov_pick | candidate[ENGINE_W-1:0];
        gov_seen   = 1'b1;
      end
    end
  end

  // Park decisions, and the command offered for dispatch: the head of ecmd
  // or a resumed block
  wire                   cmd_valid;
  wire                   head_offer;
  wire                   resume_offer;
  wire                   head_accept;
  wire                   resume_accept;
  wire [`PUD_XCMD_W-1:0] cmd_data;
  wire                   cmd_drop;
  wire                   decide_idle;

  pud_cb_decide u_decide (
      .clk           (clk),
      .rst_n         (rst_n),
      .quiesce       (quiesce),
      .s_ecmd_valid  (s_ecmd_valid),
      .s_ecmd_ready  (s_ecmd_ready),
      .s_ecmd_data   (s_ecmd_data),
      .s_rcmd_valid  (s_rcmd_valid),
      .s_rcmd_ready  (s_rcmd_ready),
      .s_rcmd_data   (s_rcmd_data),
      .urgent_valid  (urgent_valid),
      .park_blocks   (park_blocks),
      .m_cmd_valid       (cmd_valid),
      .m_cmd_head_valid  (head_offer),
      .m_cmd_resume_valid(resume_offer),
      .m_cmd_head_ready  (head_accept),
      .m_cmd_resume_ready(resume_accept),
      .m_cmd_data    (cmd_data),
      .m_cmd_drop    (cmd_drop),
      .m_pbit_valid  (m_pbit_valid),
      .m_pbit_ready  (m_pbit_ready),
      .m_pbit_park   (m_pbit_park),
      .m_lord_valid  (m_lord_valid),
      .m_lord_ready  (m_lord_ready),
      .m_lord_resume (m_lord_resume),
      .park_valid    (park_valid),
      .park_slot     (park_slot),
      .park_cb       (park_cb),
      .resume_valid  (resume_valid),
      .urgent_pending(urgent_pending),
      .resume_hold   (resume_hold),
      .idle          (decide_idle)
  );

  // A governed block waits while its engine still owes lines of an earlier
  // block. Both heads are judged from their own fields, and the offer picks
  // one at the end, because the offer carries the late reset and the
  // command mux behind it drives every field.
  wire head_governed = s_ecmd_data[`PUD_ECMD_GOV];
  wire resume_governed = s_rcmd_data[`PUD_ECMD_GOV];
  wire [ENGINE_W-1:0] head_choice = head_governed ? gov_pick : pick;
  wire [ENGINE_W-1:0] resume_choice = resume_governed ? gov_pick : pick;
  wire [ENGINE_W-1:0] choice = resume_offer ? resume_choice : head_choice;

  // The queues' free entries load in every cycle, so their data keeps the
  // choice of the command mux
  wire [ENGINE_W-1:0] queue_choice = cmd_data[`PUD_ECMD_GOV] ? gov_pick : pick;
  wire gov_ok = gov_seen && !lines_owed_pad[gov_pick];
  wire head_choice_ok = head_governed ? gov_ok : pick_ok;
  wire resume_choice_ok = resume_governed ? gov_ok : pick_ok;

  // While quiescing, commands are taken and their lines dropped. A block
  // with SOFT also needs room in the soft order queue.
  wire head_soft = s_ecmd_data[`PUD_ECMD_SOFT];
  wire resume_soft = s_rcmd_data[`PUD_ECMD_SOFT];
  wire queues_ready = route_ready && retire_ready && !quiesce;
  wire head_dispatch = queues_ready && (soft_order_ready || !head_soft) && head_choice_ok;
  wire resume_dispatch = queues_ready && (soft_order_ready || !resume_soft) && resume_choice_ok;
  wire dispatch = (head_offer && head_dispatch) || (resume_offer && resume_dispatch);
  wire soft_dispatch = (head_offer && head_dispatch && head_soft) ||
      (resume_offer && resume_dispatch && resume_soft);
  wire discard = cmd_valid && route_ready && cmd_drop;

  assign head_accept = head_dispatch || (route_ready && cmd_drop);
  assign resume_accept = resume_dispatch || (route_ready && cmd_drop);
  assign m_cmd_data = cmd_data[`PUD_ECMD_W-1:0];

  genvar index;
  generate
    for (index = 0; index < ENGINES; index = index + 1) begin : g_cmd
      assign m_cmd_valid[index] = (head_offer && head_dispatch && head_choice == index) ||
          (resume_offer && resume_dispatch && resume_choice == index);
    end
  endgenerate

  pud_fifo #(
      .WIDTH(ROUTE_W),
      .DEPTH(4)
  ) u_route (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(dispatch || discard),
      .s_ready(route_ready),
      .s_data ({discard, queue_choice}),
      .m_valid(route_valid),
      .m_ready(route_pop),
      .m_data (route_head),
      .level  (route_level)
  );

  pud_fifo #(
      .WIDTH(RETIRE_W),
      .DEPTH(RETIRE_DEPTH)
  ) u_retire (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(dispatch),
      .s_ready(retire_ready),
      .s_data ({cmd_data[`PUD_XCMD_URGENT], queue_choice}),
      .m_valid(retire_valid),
      .m_ready(retire_pop),
      .m_data ({retire_tid, retire_head}),
      .level  (retire_level)
  );

  pud_fifo #(
      .WIDTH(ENGINE_W),
      .DEPTH(SOFT_DEPTH)
  ) u_soft_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(soft_dispatch),
      .s_ready(soft_order_ready),
      .s_data (queue_choice),
      .m_valid(soft_order_valid),
      .m_ready(soft_pop),
      .m_data (soft_order_head),
      .level  (soft_level)
  );

  // With one engine every entry written is engine 0. The head is tied to it,
  // because the queue's entries are not reset.
  generate
    if (ENGINES > 1) begin : g_soft_head
      assign soft_head = soft_order_head;
    end else begin : g_soft_head_one
      wire unused_order_head = ^soft_order_head;
      assign soft_head = {ENGINE_W{1'b0}};
    end
  endgenerate

  // Line steering
  wire                route_drop = route_head[ROUTE_W-1];
  wire [ENGINE_W-1:0] route_engine = route_head[ENGINE_W-1:0];
  wire                ld_take = route_valid && (route_drop || ld_ready_pad[route_engine]);
  wire                ld_fire = s_ld_valid && ld_take;
  assign route_pop  = ld_fire && s_ld_last;

  assign s_ld_ready = ld_take;
  assign m_ld_data  = s_ld_data;
  assign m_ld_last  = s_ld_last;

  generate
    for (index = 0; index < ENGINES; index = index + 1) begin : g_ld
      assign m_ld_valid[index] = s_ld_valid && route_valid && !route_drop && route_engine == index;
    end
  endgenerate

  // Retirement in block order
  wire [ `PUD_DEC_W-1:0] head_data = dec_data_pad[retire_head*`PUD_DEC_W+:`PUD_DEC_W];
  wire [`PUD_DHDR_W-1:0] head_hdr = dec_hdr_pad[retire_head*`PUD_DHDR_W+:`PUD_DHDR_W];
  wire                   head_valid = retire_valid && dec_valid_pad[retire_head];
  wire                   out_ready;
  wire                   dec_fire = head_valid && out_ready;
  assign retire_pop = dec_fire && dec_last_pad[retire_head];

  generate
    for (index = 0; index < ENGINES; index = index + 1) begin : g_dec
      assign s_dec_ready[index] = retire_valid && out_ready && retire_head == index;
    end
  endgenerate

  wire [OUT_W-1:0] out_data;

  pud_skid #(
      .WIDTH(OUT_W)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(head_valid),
      .s_ready(out_ready),
      .s_data ({retire_tid, dec_last_pad[retire_head], head_hdr, head_data}),
      .m_valid(m_dec_valid),
      .m_ready(m_dec_ready),
      .m_data (out_data)
  );

  assign m_dec_tid  = out_data[OUT_W-1];
  assign m_dec_last = out_data[OUT_W-2];
  assign m_dec_hdr  = out_data[`PUD_DEC_W+:`PUD_DHDR_W];
  assign m_dec_data = out_data[`PUD_DEC_W-1:0];

  // Soft packets in block order, pulled from the engine at the head of the soft order queue
  wire soft_out_ready;
  wire soft_out_idle;
  wire soft_head_valid = soft_order_valid && soft_valid_pad[soft_head];
  wire soft_head_last = soft_last_pad[soft_head];
  wire [`PUD_LINE_W-1:0] soft_head_data = soft_data_pad[soft_head*`PUD_LINE_W+:`PUD_LINE_W];
  wire [`PUD_SHDR_W-1:0] soft_head_hdr = soft_hdr_pad[soft_head*`PUD_SHDR_W+:`PUD_SHDR_W];
  assign soft_pop = soft_head_valid && soft_out_ready && soft_head_last;

  generate
    for (index = 0; index < ENGINES; index = index + 1) begin : g_soft
      assign s_soft_ready[index] = soft_order_valid && soft_out_ready && soft_head == index;
    end
  endgenerate

  pud_soft_out u_soft_out (
      .clk               (clk),
      .rst_n             (rst_n),
      .quiesce           (quiesce),
      .s_soft_valid      (soft_head_valid),
      .s_soft_ready      (soft_out_ready),
      .s_soft_data       (soft_head_data),
      .s_soft_last       (soft_head_last),
      .s_soft_hdr        (soft_head_hdr),
      .m_axis_soft_tvalid(m_axis_soft_tvalid),
      .m_axis_soft_tready(m_axis_soft_tready),
      .m_axis_soft_tdata (m_axis_soft_tdata),
      .m_axis_soft_tuser (m_axis_soft_tuser),
      .m_axis_soft_tlast (m_axis_soft_tlast),
      .done_valid        (soft_done_valid),
      .done_slot         (soft_done_slot),
      .sent              (soft_sent),
      .idle              (soft_out_idle)
  );

  // Block statistics at retirement
  reg                   blk_valid_reg;
  reg [`PUD_ITER_W-1:0] blk_iters_reg;
  reg                   blk_early_reg;
  reg                   blk_deadline_reg;
  reg                   blk_capped_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      blk_valid_reg <= 1'b0;
    end else begin
      blk_valid_reg <= retire_pop;
    end
  end

  always @(posedge clk) begin
    if (retire_pop) begin
      blk_iters_reg <= head_hdr[`PUD_DHDR_ITERS];
      blk_early_reg <= head_hdr[`PUD_DHDR_STOP] == `PUD_STOP_SYNDROME ||
          head_hdr[`PUD_DHDR_STOP] == `PUD_STOP_CRC;
      blk_deadline_reg <= head_hdr[`PUD_DHDR_STOP] == `PUD_STOP_DEADLINE;
      blk_capped_reg <= head_hdr[`PUD_DHDR_CAPPED];
    end
  end

  assign blk_valid = blk_valid_reg;
  assign blk_iters = blk_iters_reg;
  assign blk_early = blk_early_reg;
  assign blk_deadline = blk_valid_reg && blk_deadline_reg;
  assign blk_capped = blk_valid_reg && blk_capped_reg;

  // Per-engine bookkeeping
  always @(posedge clk) begin
    if (!rst_n) begin
      lines_owed_reg <= {ENGINES{1'b0}};
      for (engine = 0; engine < ENGINES; engine = engine + 1) begin
        in_flight_reg[engine] <= {COUNT_W{1'b0}};
      end
    end else begin
      for (engine = 0; engine < ENGINES; engine = engine + 1) begin
        if (dispatch && choice == engine[ENGINE_W-1:0]) begin
          lines_owed_reg[engine] <= 1'b1;
        end else if (route_pop && !route_drop && route_engine == engine[ENGINE_W-1:0]) begin
          lines_owed_reg[engine] <= 1'b0;
        end
        case ({
          dispatch && choice == engine[ENGINE_W-1:0],
          retire_pop && retire_head == engine[ENGINE_W-1:0]
        })
          2'b10:   in_flight_reg[engine] <= in_flight_reg[engine] + 1'b1;
          2'b01:   in_flight_reg[engine] <= in_flight_reg[engine] - 1'b1;
          default: ;
        endcase
      end
    end
  end

  assign idle = !route_valid && !retire_valid && !m_dec_valid && !s_ecmd_valid && !soft_order_valid &&
      soft_out_idle && decide_idle;

  wire unused_levels = ^{retire_level, route_level, soft_level};
  wire unused_harq4 = cmd_data[`PUD_XCMD_HARQ4];

endmodule
