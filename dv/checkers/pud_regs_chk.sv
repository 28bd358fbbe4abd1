// Register port handshakes, record order and interrupt level
`include "pud_defs.vh"

module pud_regs_chk (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     s_axil_awvalid,
    input wire                     s_axil_awready,
    input wire                     s_axil_wvalid,
    input wire                     s_axil_wready,
    input wire                     s_axil_bvalid,
    input wire                     s_axil_bready,
    input wire                     s_axil_arvalid,
    input wire                     s_axil_arready,
    input wire                     s_axil_rvalid,
    input wire                     s_axil_rready,
    input wire [             31:0] s_axil_rdata,
    input wire                     slot_free_valid,
    input wire [  `PUD_SLOT_W-1:0] slot_free_slot,
    input wire                     job_valid,
    input wire [  `PUD_SLOT_W-1:0] job_slot,
    input wire [              5:0] job_expect,
    input wire [   `PUD_ERR_W-1:0] job_flags,
    input wire                     job_urgent,
    input wire                     job_no_preempt,
    input wire                     ingest_err_valid,
    input wire [  `PUD_SLOT_W-1:0] ingest_err_slot,
    input wire                     ingest_close_valid,
    input wire [  `PUD_SLOT_W-1:0] ingest_close_slot,
    input wire                     harq_done_valid,
    input wire [  `PUD_SLOT_W-1:0] harq_done_slot,
    input wire [              2:0] uci_done_valid,
    input wire [3*`PUD_SLOT_W-1:0] uci_done_slot,
    input wire                     tb_valid,
    input wire [  `PUD_SLOT_W-1:0] tb_slot,
    input wire                     soft_done_valid,
    input wire [  `PUD_SLOT_W-1:0] soft_done_slot,
    input wire                     park_valid,
    input wire [  `PUD_SLOT_W-1:0] park_slot,
    input wire                     quiesce,
    input wire                     all_idle,
    input wire [              3:0] irq_status_reg,
    input wire [              3:0] irq_enable_reg,
    input wire [              4:0] in_flight_reg,
    input wire [              4:0] comp_level,
    input wire                     wr_time,
    input wire [  `PUD_TIME_W-1:0] time_now,
    input wire                     irq
);

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("regs: ready during reset");

  a_no_response_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_axil_bvalid && !s_axil_rvalid)
  else $error("regs: response after reset");

  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid)
  else $error("regs: bvalid dropped");

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata))
  else $error("regs: read data not held");

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !s_axil_arready)
  else $error("regs: second read accepted");

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_reg & irq_enable_reg))
  else $error("regs: irq does not follow status and enable");

  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) comp_level <= 5'd16 && in_flight_reg <= 5'd16)
  else $error("regs: FIFO level or jobs in flight above 16");

  // TIME starts from 0 and steps by one, except after a write
  a_time_from_reset :
  assert property (@(posedge clk) rst_n && !$past(rst_n) |-> time_now == '0)
  else $error("regs: TIME not 0 after reset");

  a_time_step :
  assert property (@(posedge clk) rst_n && $past(rst_n) && !$past(wr_time) |->
      time_now == $past(time_now) + 1'b1)
  else $error("regs: TIME did not count");

  c_time_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) $past(&time_now) && time_now == '0);

  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) comp_level == 5'd16);

  // Slots in flight, from job report to record
  reg [`PUD_SLOTS-1:0] in_flight_slots_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      in_flight_slots_reg <= {`PUD_SLOTS{1'b0}};
    end else begin
      if (slot_free_valid) in_flight_slots_reg[slot_free_slot] <= 1'b0;
      if (job_valid) in_flight_slots_reg[job_slot] <= 1'b1;
    end
  end

  function automatic logic live(input logic [`PUD_SLOT_W-1:0] slot);
    live = in_flight_slots_reg[slot] && !(slot_free_valid && slot_free_slot == slot);
  endfunction

  // Per job in flight: URGENT served with preemption, NO_PREEMPT, the parts
  // reported so far, and the jobs that were in flight at its report, which
  // are the older ones
  reg [`PUD_SLOTS-1:0] urgent_slots_reg;
  reg [`PUD_SLOTS-1:0] no_preempt_slots_reg;
  reg [6:0] expect_slots_reg[`PUD_SLOTS];
  reg [6:0] got_slots_reg[`PUD_SLOTS];
  reg [`PUD_SLOTS-1:0] older_reg[`PUD_SLOTS];

  always @(posedge clk) begin
    if (!rst_n) begin
      urgent_slots_reg <= '0;
      no_preempt_slots_reg <= '0;
      for (int s = 0; s < `PUD_SLOTS; s++) begin
        older_reg[s] <= '0;
        got_slots_reg[s] <= '0;
      end
    end else begin
      for (int s = 0; s < `PUD_SLOTS; s++) begin
        if (slot_free_valid) older_reg[s][slot_free_slot] <= 1'b0;
        if (live(s[`PUD_SLOT_W-1:0])) begin
          got_slots_reg[s] <= got_slots_reg[s] | {
              ingest_close_valid && ingest_close_slot == s,
              soft_done_valid && soft_done_slot == s,
              harq_done_valid && harq_done_slot == s,
              tb_valid && tb_slot == s,
              uci_done_valid[2] && uci_done_slot[2*`PUD_SLOT_W+:`PUD_SLOT_W] == s,
              uci_done_valid[1] && uci_done_slot[`PUD_SLOT_W+:`PUD_SLOT_W] == s,
              uci_done_valid[0] && uci_done_slot[0+:`PUD_SLOT_W] == s};
        end
      end
      if (job_valid) begin
        urgent_slots_reg[job_slot] <= job_urgent && !job_no_preempt;
        no_preempt_slots_reg[job_slot] <= job_no_preempt;
        // An accepted job also waits for the close of its beats
        expect_slots_reg[job_slot] <= {!job_flags[`PUD_ERR_DESC] && !job_flags[`PUD_ERR_DESC_AXI], job_expect};
        got_slots_reg[job_slot] <= '0;
        older_reg[job_slot] <= in_flight_slots_reg &
            ~(slot_free_valid ? `PUD_SLOTS'(1) << slot_free_slot : '0);
      end
    end
  end

  wire [`PUD_SLOTS-1:0] free_older = older_reg[slot_free_slot];
  wire free_complete = (got_slots_reg[slot_free_slot] & expect_slots_reg[slot_free_slot]) ==
      expect_slots_reg[slot_free_slot];

  // Only an URGENT job may complete ahead of an older job
  a_urgent_only_overtakes :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_free_valid && !urgent_slots_reg[slot_free_slot] |-> free_older == '0)
  else $error("regs: record of a job without URGENT written while an older job is in flight");

  // A record waits for every part of its job, unless a quiesce forces it
  a_record_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_free_valid |-> free_complete || (quiesce && all_idle))
  else $error("regs: record written before every part of its job reported");

  a_record_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_free_valid |-> in_flight_slots_reg[slot_free_slot])
  else $error("regs: record written for a slot with no job in flight");

  c_out_of_order_record :
  cover property (@(posedge clk) disable iff (!rst_n) slot_free_valid && free_older != '0);

  c_no_preempt_record :
  cover property (@(posedge clk) disable iff (!rst_n)
      slot_free_valid && no_preempt_slots_reg[slot_free_slot]);

  // A unit test that sends stale events on purpose sets this
  bit   stale_allowed = 1'b0;

  logic stale_event;
  always_comb begin
    stale_event = (ingest_err_valid && !live(ingest_err_slot)) ||
        (ingest_close_valid && !live(ingest_close_slot)) ||
        (harq_done_valid && !live(harq_done_slot)) || (tb_valid && !live(tb_slot)) ||
        (soft_done_valid && !live(soft_done_slot)) || (park_valid && !live(park_slot));
    for (int i = 0; i < 3; i++) begin
      if (uci_done_valid[i] && !live(uci_done_slot[i*`PUD_SLOT_W+:`PUD_SLOT_W])) stale_event = 1'b1;
    end
  end

  a_event_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) stale_event |-> stale_allowed)
  else $error("regs: event for a slot with no job in flight");

endmodule

bind pud_regs pud_regs_chk u_regs_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axil_awvalid  (s_axil_awvalid),
    .s_axil_awready  (s_axil_awready),
    .s_axil_wvalid   (s_axil_wvalid),
    .s_axil_wready   (s_axil_wready),
    .s_axil_bvalid   (s_axil_bvalid),
    .s_axil_bready   (s_axil_bready),
    .s_axil_arvalid  (s_axil_arvalid),
    .s_axil_arready  (s_axil_arready),
    .s_axil_rvalid   (s_axil_rvalid),
    .s_axil_rready   (s_axil_rready),
    .s_axil_rdata    (s_axil_rdata),
    .slot_free_valid (slot_free_valid),
    .slot_free_slot  (slot_free_slot),
    .job_valid       (job_valid),
    .job_slot        (job_slot),
    .job_expect      (job_expect),
    .job_flags       (job_flags),
    .job_urgent      (job_urgent),
    .job_no_preempt  (job_no_preempt),
    .ingest_err_valid(ingest_err_valid),
    .ingest_err_slot (ingest_err_slot),
    .ingest_close_valid(close_valid),
    .ingest_close_slot(close_slot),
    .harq_done_valid (harq_done_valid),
    .harq_done_slot  (harq_done_slot),
    .uci_done_valid  (uci_done_valid),
    .uci_done_slot   (uci_done_slot),
    .tb_valid        (tb_valid),
    .tb_slot         (tb_slot),
    .soft_done_valid (soft_done_valid),
    .soft_done_slot  (soft_done_slot),
    .park_valid      (park_valid),
    .park_slot       (park_slot),
    .quiesce         (quiesce_reg),
    .all_idle        (all_idle),
    .irq_status_reg  (irq_status_reg),
    .irq_enable_reg  (irq_enable_reg),
    .in_flight_reg   (in_flight_reg),
    .comp_level      (comp_level),
    .wr_time         (wr_time),
    .time_now        (time_now),
    .irq             (irq)
);

bind pud_regs_fifo pud_fifo_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .LEVEL_W(LEVEL_W)
) u_fifo_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .level  (level)
);

bind pud_regs_fifo pud_stream_chk #(
    .WIDTH(WIDTH),
    .NAME ("completion FIFO output")
) u_fifo_out_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(m_valid),
    .ready(m_ready),
    .data (m_data)
);
