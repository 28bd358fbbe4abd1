// Job front end
//
// We read descriptors off the ring into free job slots with several reads
// outstanding, park each header and symbol plan in per-slot RAMs, and derive
// one job while the next ones arrive. Every record of a job is pushed into
// the per-consumer queues in one cycle, and a slot comes back when its
// completion record is written. Code blocks that the scheduler parks are noted
// and their scheduler and HARQ records issued again for the resume.
`include "pud_defs.vh"

module pud_frontend (
    input wire clk,
    input wire rst_n,

    // Ring control from the register file
    input  wire                   enable,
    input  wire                   quiesce,
    input  wire [`PUD_ADDR_W-1:0] ring_base,
    input  wire [           15:0] ring_head,
    input  wire [           15:0] ring_tail,
    output wire                   fetch_issued,
    input  wire                   slot_free_valid,
    input  wire [`PUD_SLOT_W-1:0] slot_free_slot,
    output wire                   idle,

    // Descriptor read master
    output wire                        m_axi_desc_arvalid,
    input  wire                        m_axi_desc_arready,
    output wire [  `PUD_DESC_ID_W-1:0] m_axi_desc_arid,
    output wire [     `PUD_ADDR_W-1:0] m_axi_desc_araddr,
    output wire [                 7:0] m_axi_desc_arlen,
    output wire [                 2:0] m_axi_desc_arsize,
    output wire [                 1:0] m_axi_desc_arburst,
    input  wire                        m_axi_desc_rvalid,
    output wire                        m_axi_desc_rready,
    input  wire [  `PUD_DESC_ID_W-1:0] m_axi_desc_rid,
    input  wire [`PUD_DESC_DATA_W-1:0] m_axi_desc_rdata,
    input  wire [                 1:0] m_axi_desc_rresp,
    input  wire                        m_axi_desc_rlast,

    // Ingest
    output wire                   m_ijob_valid,
    input  wire                   m_ijob_ready,
    output wire [`PUD_IJOB_W-1:0] m_ijob_data,
    output wire                   m_srec_valid,
    input  wire                   m_srec_ready,
    output wire [`PUD_SREC_W-1:0] m_srec_data,

    // UCI rate recovery, one per class
    output wire                   m_ujob_ack_valid,
    input  wire                   m_ujob_ack_ready,
    output wire [`PUD_UJOB_W-1:0] m_ujob_ack_data,
    output wire                   m_ujob_csi1_valid,
    input  wire                   m_ujob_csi1_ready,
    output wire [`PUD_UJOB_W-1:0] m_ujob_csi1_data,
    output wire                   m_ujob_csi2_valid,
    input  wire                   m_ujob_csi2_ready,
    output wire [`PUD_UJOB_W-1:0] m_ujob_csi2_data,

    // UL-SCH rate recovery, HARQ manager and scheduler
    output wire                   m_ljob_valid,
    input  wire                   m_ljob_ready,
    output wire [`PUD_LJOB_W-1:0] m_ljob_data,
    output wire                   m_hblk_valid,
    input  wire                   m_hblk_ready,
    output wire [`PUD_HBLK_W-1:0] m_hblk_data,
    output wire                   m_ecmd_valid,
    input  wire                   m_ecmd_ready,
    output wire [`PUD_XCMD_W-1:0] m_ecmd_data,

    // Job report and events to the register file
    output wire                   job_valid,
    output wire [`PUD_SLOT_W-1:0] job_slot,
    output wire [ `PUD_TAG_W-1:0] job_tag,
    output wire                   job_part1,
    output wire [ `PUD_ERR_W-1:0] job_flags,
    output wire [            15:0] job_ring_index,
    output wire [            4:0] job_expect,
    output wire                   desc_stray,
    output wire                   desc_axi_err,

    // Preemption
    input  wire [`PUD_PARK_BLOCKS_W-1:0] park_blocks,
    output wire                          urgent_valid,
    input  wire                          park_valid,
    input  wire [       `PUD_SLOT_W-1:0] park_slot,
    input  wire [          `PUD_C_W-1:0] park_cb,
    output wire                          m_rblk_valid,
    input  wire                          m_rblk_ready,
    output wire [       `PUD_HBLK_W-1:0] m_rblk_data,
    output wire                          m_rcmd_valid,
    input  wire                          m_rcmd_ready,
    output wire [       `PUD_XCMD_W-1:0] m_rcmd_data,
    output wire                          job_urgent,
    output wire                          job_no_preempt
);

  localparam QUEUE_DEPTH = 4;
  localparam PLAN_DEPTH = `PUD_SLOTS * 16;
  localparam HEADER_DEPTH = `PUD_SLOTS * 8;
  localparam SUMMARY_W = `PUD_SLOT_W + 2 + 16 + `PUD_A_W;

  // Slots
  reg [`PUD_SLOTS-1:0] slot_busy_reg;
  reg [`PUD_SLOT_W-1:0] alloc_slot_reg;

  wire fetch_can_start;
  wire fetch_busy;
  wire calc_busy;
  wire                   fetch_start = enable && !quiesce && (ring_head != ring_tail) &&
      !slot_busy_reg[alloc_slot_reg] && fetch_can_start;
  wire [`PUD_ADDR_W-1:0] fetch_addr = ring_base + {15'd0, ring_head, 9'd0};

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_busy_reg  <= {`PUD_SLOTS{1'b0}};
      alloc_slot_reg <= {`PUD_SLOT_W{1'b0}};
    end else begin
      if (slot_free_valid) slot_busy_reg[slot_free_slot] <= 1'b0;
      if (fetch_issued) begin
        slot_busy_reg[alloc_slot_reg] <= 1'b1;
        alloc_slot_reg <= alloc_slot_reg + 1'b1;
      end
    end
  end

  // Fetch and plan checks
  wire                        header_wr_en;
  wire [     `PUD_SLOT_W+2:0] header_wr_addr;
  wire [`PUD_DESC_DATA_W-1:0] header_wr_data;
  wire                        header_rd_en;
  wire [     `PUD_SLOT_W+2:0] header_rd_addr;
  wire [`PUD_DESC_DATA_W-1:0] header_rd_data;
  wire                        plan_wr_en;
  wire [     `PUD_SLOT_W+3:0] plan_wr_addr;
  wire [     `PUD_SREC_W-1:0] plan_wr_data;
  wire                        plan_rd_en;
  wire [     `PUD_SLOT_W+3:0] plan_rd_addr;
  wire [     `PUD_SREC_W-1:0] plan_rd_data;

  wire                        summary_valid;
  wire [     `PUD_SLOT_W-1:0] summary_slot;
  wire                        summary_axi_error;
  wire                        summary_plan_fail;
  wire [                15:0] summary_ulsch_res;
  wire [        `PUD_A_W-1:0] summary_total_llr;

  pud_fe_fetch u_fetch (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (fetch_start),
      .start_addr        (fetch_addr),
      .can_start         (fetch_can_start),
      .issued            (fetch_issued),
      .busy              (fetch_busy),
      .m_axi_desc_arvalid(m_axi_desc_arvalid),
      .m_axi_desc_arready(m_axi_desc_arready),
      .m_axi_desc_arid   (m_axi_desc_arid),
      .m_axi_desc_araddr (m_axi_desc_araddr),
      .m_axi_desc_arlen  (m_axi_desc_arlen),
      .m_axi_desc_arsize (m_axi_desc_arsize),
      .m_axi_desc_arburst(m_axi_desc_arburst),
      .m_axi_desc_rvalid (m_axi_desc_rvalid),
      .m_axi_desc_rready (m_axi_desc_rready),
      .m_axi_desc_rid    (m_axi_desc_rid),
      .m_axi_desc_rdata  (m_axi_desc_rdata),
      .m_axi_desc_rresp  (m_axi_desc_rresp),
      .m_axi_desc_rlast  (m_axi_desc_rlast),
      .header_wr_en      (header_wr_en),
      .header_wr_addr    (header_wr_addr),
      .header_wr_data    (header_wr_data),
      .plan_wr_en        (plan_wr_en),
      .plan_wr_addr      (plan_wr_addr),
      .plan_wr_data      (plan_wr_data),
      .summary_valid     (summary_valid),
      .summary_slot      (summary_slot),
      .summary_axi_error (summary_axi_error),
      .summary_plan_fail (summary_plan_fail),
      .summary_ulsch_res (summary_ulsch_res),
      .summary_total_llr (summary_total_llr),
      .stray             (desc_stray),
      .axi_err_beat      (desc_axi_err)
  );

  pud_ram_1r1w #(
      .DEPTH(HEADER_DEPTH),
      .WIDTH(`PUD_DESC_DATA_W)
  ) u_header (
      .clk    (clk),
      .wr_en  (header_wr_en),
      .wr_addr(header_wr_addr),
      .wr_data(header_wr_data),
      .rd_en  (header_rd_en),
      .rd_addr(header_rd_addr),
      .rd_data(header_rd_data)
  );

  pud_ram_1r1w #(
      .DEPTH(PLAN_DEPTH),
      .WIDTH(`PUD_SREC_W)
  ) u_plan (
      .clk    (clk),
      .wr_en  (plan_wr_en),
      .wr_addr(plan_wr_addr),
      .wr_data(plan_wr_data),
      .rd_en  (plan_rd_en),
      .rd_addr(plan_rd_addr),
      .rd_data(plan_rd_data)
  );

  // Fetched jobs waiting for the calculator, at most one per busy slot, so it never fills
  wire                   summary_ready;
  wire                   pending_valid;
  wire                   pending_ready;
  wire [  SUMMARY_W-1:0] pending_data;
  wire [  `PUD_SLOT_W:0] unused_pending_level;
  wire                   unused_summary_ready = summary_ready;

  wire [`PUD_SLOT_W-1:0] pending_slot;
  wire                   pending_axi_error;
  wire                   pending_plan_fail;
  wire [           15:0] pending_ulsch_res;
  wire [   `PUD_A_W-1:0] pending_total_llr;

  pud_fifo #(
      .WIDTH(SUMMARY_W),
      .DEPTH(`PUD_SLOTS)
  ) u_pending (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(summary_valid),
      .s_ready(summary_ready),
      .s_data({
        summary_slot, summary_axi_error, summary_plan_fail, summary_ulsch_res, summary_total_llr
      }),
      .m_valid(pending_valid),
      .m_ready(pending_ready),
      .m_data(pending_data),
      .level(unused_pending_level)
  );

  assign {pending_slot, pending_axi_error, pending_plan_fail, pending_ulsch_res,
          pending_total_llr} = pending_data;

  // Parameter calculator
  wire                     push_valid;
  wire                     push_ready;
  wire                     accepted;
  wire                     has_ulsch;
  wire [  `PUD_IJOB_W-1:0] ijob;
  wire [  `PUD_UJOB_W-1:0] ujob_ack;
  wire [  `PUD_UJOB_W-1:0] ujob_csi1;
  wire [  `PUD_UJOB_W-1:0] ujob_csi2;
  wire [  `PUD_LJOB_W-1:0] ljob;
  wire [  `PUD_ECMD_W-1:0] ecmd_template;
  wire [  `PUD_ROWS_W-1:0] rows0;
  wire [  `PUD_ROWS_W-1:0] rows1;
  wire [     `PUD_C_W-1:0] c_e0;
  wire [  `PUD_ADDR_W-1:0] harq_addr;
  wire [`PUD_NLINES_W-1:0] nlines;
  wire                     combine;
  wire                     harq4;
  wire [     `PUD_C_W-1:0] code_blocks;
  wire [              3:0] nsym;
  wire [  `PUD_SLOT_W-1:0] calc_slot;
  wire                     urgent;
  wire                     region_start;
  wire [  `PUD_ADDR_W-1:0] region_base;

  pud_fe_calc u_calc (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (pending_valid),
      .start_ready    (pending_ready),
      .start_slot     (pending_slot),
      .start_axi_error(pending_axi_error),
      .start_plan_fail(pending_plan_fail),
      .start_ulsch_res(pending_ulsch_res),
      .start_total_llr(pending_total_llr),
      .header_rd_en   (header_rd_en),
      .header_rd_addr (header_rd_addr),
      .header_rd_data (header_rd_data),
      .busy           (calc_busy),
      .push_valid     (push_valid),
      .push_ready     (push_ready),
      .accepted       (accepted),
      .has_ulsch      (has_ulsch),
      .ijob           (ijob),
      .ujob_ack       (ujob_ack),
      .ujob_csi1      (ujob_csi1),
      .ujob_csi2      (ujob_csi2),
      .ljob           (ljob),
      .ecmd_template  (ecmd_template),
      .rows0          (rows0),
      .rows1          (rows1),
      .c_e0           (c_e0),
      .harq_addr      (harq_addr),
      .nlines         (nlines),
      .combine        (combine),
      .harq4          (harq4),
      .code_blocks    (code_blocks),
      .nsym           (nsym),
      .slot           (calc_slot),
      .urgent         (urgent),
      .region_start   (region_start),
      .region_base    (region_base),
      .tag            (job_tag),
      .part1          (job_part1),
      .err_flags      (job_flags),
      .expect_parts   (job_expect)
  );

  // Record queues
  wire ijob_ready;
  wire srec_ready;
  wire ujob_ack_ready;
  wire ujob_csi1_ready;
  wire ujob_csi2_ready;
  wire ljob_ready;
  wire hblk_ready;
  wire ecmd_ready;

  assign push_ready = ijob_ready &&
      (!accepted || (srec_ready && ujob_ack_ready && ujob_csi1_ready && ujob_csi2_ready)) &&
      (!has_ulsch || (ljob_ready && hblk_ready && ecmd_ready));

  wire push = push_valid && push_ready;
  wire push_accepted = push && accepted;
  wire push_ulsch = push && has_ulsch;

  assign job_valid = push;
  assign job_slot  = calc_slot;

  // Region check of URGENT jobs
  wire served_urgent;
  wire no_preempt;

  pud_fe_region u_region (
      .clk            (clk),
      .rst_n          (rst_n),
      .scan_start     (region_start),
      .scan_base      (region_base),
      .urgent         (urgent),
      .harq4          (harq4),
      .blocks         (code_blocks),
      .has_ulsch      (has_ulsch),
      .push           (push),
      .push_slot      (calc_slot),
      .park_blocks    (park_blocks),
      .slot_free_valid(slot_free_valid),
      .slot_free_slot (slot_free_slot),
      .served_urgent  (served_urgent),
      .no_preempt     (no_preempt)
  );

  assign urgent_valid = push_ulsch && served_urgent;
  assign job_urgent = served_urgent;
  assign job_no_preempt = no_preempt;

  wire [`PUD_XCMD_W-1:0] xcmd_template = {harq4, served_urgent, ecmd_template};

  wire [2:0] ijob_level;
  wire [2:0] ujob_ack_level;
  wire [2:0] ujob_csi1_level;
  wire [2:0] ujob_csi2_level;
  wire [2:0] ljob_level;

  pud_fifo #(
      .WIDTH(`PUD_IJOB_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_ijob_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push),
      .s_ready(ijob_ready),
      .s_data (ijob),
      .m_valid(m_ijob_valid),
      .m_ready(m_ijob_ready),
      .m_data (m_ijob_data),
      .level  (ijob_level)
  );

  pud_fifo #(
      .WIDTH(`PUD_UJOB_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_ujob_ack_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push_accepted),
      .s_ready(ujob_ack_ready),
      .s_data (ujob_ack),
      .m_valid(m_ujob_ack_valid),
      .m_ready(m_ujob_ack_ready),
      .m_data (m_ujob_ack_data),
      .level  (ujob_ack_level)
  );

  pud_fifo #(
      .WIDTH(`PUD_UJOB_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_ujob_csi1_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push_accepted),
      .s_ready(ujob_csi1_ready),
      .s_data (ujob_csi1),
      .m_valid(m_ujob_csi1_valid),
      .m_ready(m_ujob_csi1_ready),
      .m_data (m_ujob_csi1_data),
      .level  (ujob_csi1_level)
  );

  pud_fifo #(
      .WIDTH(`PUD_UJOB_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_ujob_csi2_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push_accepted),
      .s_ready(ujob_csi2_ready),
      .s_data (ujob_csi2),
      .m_valid(m_ujob_csi2_valid),
      .m_ready(m_ujob_csi2_ready),
      .m_data (m_ujob_csi2_data),
      .level  (ujob_csi2_level)
  );

  pud_fifo #(
      .WIDTH(`PUD_LJOB_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_ljob_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push_ulsch),
      .s_ready(ljob_ready),
      .s_data (ljob),
      .m_valid(m_ljob_valid),
      .m_ready(m_ljob_ready),
      .m_data (m_ljob_data),
      .level  (ljob_level)
  );

  wire srec_idle;
  wire hblk_idle;
  wire ecmd_idle;

  pud_fe_srec_out #(
      .DEPTH(QUEUE_DEPTH)
  ) u_srec_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (push_accepted),
      .s_ready     (srec_ready),
      .s_slot      (calc_slot),
      .s_nsym      (nsym),
      .plan_rd_en  (plan_rd_en),
      .plan_rd_addr(plan_rd_addr),
      .plan_rd_data(plan_rd_data),
      .m_srec_valid(m_srec_valid),
      .m_srec_ready(m_srec_ready),
      .m_srec_data (m_srec_data),
      .idle        (srec_idle)
  );

  pud_fe_hblk_out #(
      .DEPTH(QUEUE_DEPTH)
  ) u_hblk_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (push_ulsch),
      .s_ready     (hblk_ready),
      .s_slot      (calc_slot),
      .s_blocks    (code_blocks),
      .s_addr      (harq_addr),
      .s_nlines    (nlines),
      .s_combine   (combine),
      .s_harq4     (harq4),
      .m_hblk_valid(m_hblk_valid),
      .m_hblk_ready(m_hblk_ready),
      .m_hblk_data (m_hblk_data),
      .idle        (hblk_idle)
  );

  pud_fe_ecmd_out #(
      .DEPTH(QUEUE_DEPTH)
  ) u_ecmd_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (push_ulsch),
      .s_ready     (ecmd_ready),
      .s_template  (xcmd_template),
      .s_rows0     (rows0),
      .s_rows1     (rows1),
      .s_c_e0      (c_e0),
      .m_ecmd_valid(m_ecmd_valid),
      .m_ecmd_ready(m_ecmd_ready),
      .m_ecmd_data (m_ecmd_data),
      .idle        (ecmd_idle)
  );

  // Resume records of parked blocks
  wire resume_idle;

  pud_fe_resume u_resume (
      .clk         (clk),
      .rst_n       (rst_n),
      .quiesce     (quiesce),
      .job_valid   (push_ulsch),
      .job_slot    (calc_slot),
      .job_template(xcmd_template),
      .job_rows0   (rows0),
      .job_rows1   (rows1),
      .job_c_e0    (c_e0),
      .job_addr    (harq_addr),
      .job_nlines  (nlines),
      .job_combine (combine),
      .job_harq4   (harq4),
      .park_valid  (park_valid),
      .park_slot   (park_slot),
      .park_cb     (park_cb),
      .m_rcmd_valid(m_rcmd_valid),
      .m_rcmd_ready(m_rcmd_ready),
      .m_rcmd_data (m_rcmd_data),
      .m_rblk_valid(m_rblk_valid),
      .m_rblk_ready(m_rblk_ready),
      .m_rblk_data (m_rblk_data),
      .idle        (resume_idle)
  );

  assign idle = !fetch_busy && !pending_valid && !calc_busy && srec_idle && hblk_idle && ecmd_idle &&
      (ijob_level == 3'd0) && (ujob_ack_level == 3'd0) && (ujob_csi1_level == 3'd0) &&
      (ujob_csi2_level == 3'd0) && (ljob_level == 3'd0) && resume_idle;

  // Ring slot of each job, RING_HEAD as its fetch was issued. RING_HEAD only
  // moves after the issue, so we take it with the read address and keep the
  // slot array off the ring_head input, which already feeds the address adder.
  reg [15:0] fetch_index_reg;
  reg [15:0] ring_index_reg[0:`PUD_SLOTS-1];

  always @(posedge clk) begin
    if (fetch_start && fetch_can_start) fetch_index_reg <= ring_head;
    if (fetch_issued) ring_index_reg[alloc_slot_reg] <= fetch_index_reg;
  end

  assign job_ring_index = ring_index_reg[calc_slot];

endmodule
