// Completion assembly and the completion record FIFO
//
// Each job slot collects its error flags, the ingest's close, UCI done events,
// HARQ report, TB status and soft report as they arrive. The oldest job is
// written to the FIFO once every part that its job report asked for has come
// in, and for an accepted job also the close of its beats, or, while
// quiescing with every unit idle, at once with the ABORT flag. When the oldest
// job cannot go, the first complete URGENT job behind it goes instead, and the
// oldest pointer later steps over that slot. Events for a slot with no job in
// flight are dropped.
`include "pud_defs.vh"

module pud_regs_comp (
    input wire clk,
    input wire rst_n,

    // Job report from the front end
    input wire                   job_valid,
    input wire [`PUD_SLOT_W-1:0] job_slot,
    input wire [ `PUD_TAG_W-1:0] job_tag,
    input wire                   job_part1,
    input wire [ `PUD_ERR_W-1:0] job_flags,
    input wire [            5:0] job_expect,
    input wire [           15:0] job_ring_index,
    input wire                   job_urgent,
    input wire                   job_no_preempt,

    // Unit events
    input wire                     ingest_err_valid,
    input wire [  `PUD_SLOT_W-1:0] ingest_err_slot,
    input wire [   `PUD_ERR_W-1:0] ingest_err_flags,
    input wire                     ingest_close_valid,
    input wire [  `PUD_SLOT_W-1:0] ingest_close_slot,
    input wire                     harq_done_valid,
    input wire [  `PUD_SLOT_W-1:0] harq_done_slot,
    input wire [   `PUD_ERR_W-1:0] harq_done_flags,
    input wire [              2:0] uci_done_valid,
    input wire [3*`PUD_SLOT_W-1:0] uci_done_slot,
    input wire [              2:0] uci_done_abort,
    input wire                     tb_valid,
    input wire [  `PUD_SLOT_W-1:0] tb_slot,
    input wire [  `PUD_TBST_W-1:0] tb_status,
    input wire [ `PUD_TBGOV_W-1:0] tb_gov,
    input wire                     soft_done_valid,
    input wire [  `PUD_SLOT_W-1:0] soft_done_slot,
    input wire                     park_valid,
    input wire [  `PUD_SLOT_W-1:0] park_slot,

    // Abort every job in flight
    input wire force_abort,

    // Record FIFO
    input  wire         pop,
    output wire [127:0] head_record,
    output wire [  4:0] level,

    // Record written
    output wire                   written,
    output wire [`PUD_SLOT_W-1:0] written_slot,
    output wire [ `PUD_ERR_W-1:0] written_flags,
    output wire                   written_tb,
    output wire                   written_crc_ok,
    output wire                   written_late,

    // First park event of a job in flight
    output wire first_park
);

  localparam SLOTS = `PUD_SLOTS;
  localparam FIFO_DEPTH = 16;
  localparam RECORD_W = 128;
  localparam [`PUD_ERR_W-1:0] RECORD_FLAGS = 8'h1f;
  localparam PARTS = 7;
  localparam EXPECT_TB = 3;
  localparam [`PUD_ERR_W-1:0] ABORT_FLAG = 8'd1 << `PUD_ERR_ABORT;

  reg [SLOTS-1:0] known_reg;
  reg [`PUD_TAG_W-1:0] tag_reg[0:SLOTS-1];
  reg [SLOTS-1:0] part1_reg;
  reg [PARTS-1:0] expect_reg[0:SLOTS-1];
  reg [PARTS-1:0] got_reg[0:SLOTS-1];
  reg [`PUD_ERR_W-1:0] flags_reg[0:SLOTS-1];
  reg [`PUD_TBST_W-1:0] status_reg[0:SLOTS-1];
  reg [15:0] ring_index_reg[0:SLOTS-1];
  reg [`PUD_TBGOV_W-1:0] gov_reg[0:SLOTS-1];
  reg [`PUD_SLOT_W-1:0] head_reg;

  // Preemption state per slot
  reg [SLOTS-1:0] urgent_reg;
  reg [SLOTS-1:0] no_preempt_reg;
  reg [SLOTS-1:0] preempted_reg;
  reg [SLOTS-1:0] skip_reg;
  reg pick_valid_reg;
  reg [`PUD_SLOT_W-1:0] pick_slot_reg;

  // A rejected job has no beats to close, so only an accepted one waits
  wire job_accepted = !job_flags[`PUD_ERR_DESC] && !job_flags[`PUD_ERR_DESC_AXI];

  // A UCI packet that the quiesce cut or dropped aborts its job
  reg [SLOTS-1:0] uci_abort_vec;
  integer class_slot;
  always @(*) begin
    for (class_slot = 0; class_slot < SLOTS; class_slot = class_slot + 1) begin
      uci_abort_vec[class_slot] =
          (uci_done_valid[0] && uci_done_abort[0] &&
           uci_done_slot[`PUD_SLOT_W-1:0] == class_slot[`PUD_SLOT_W-1:0]) ||
          (uci_done_valid[1] && uci_done_abort[1] &&
           uci_done_slot[2*`PUD_SLOT_W-1:`PUD_SLOT_W] == class_slot[`PUD_SLOT_W-1:0]) ||
          (uci_done_valid[2] && uci_done_abort[2] &&
           uci_done_slot[3*`PUD_SLOT_W-1:2*`PUD_SLOT_W] == class_slot[`PUD_SLOT_W-1:0]);
    end
  end

  wire fifo_ready;
  wire fifo_valid;

  // Complete oldest job first, then the URGENT pick of the cycle before, then
  // the oldest job forced by a quiesce. The force only enables the write,
  // because the idle levels behind it come from every unit and must stay off
  // the record mux.
  wire [`PUD_SLOT_W-1:0] head = head_reg;

  // Completeness of every slot from registers, so the oldest job's test is a
  // one-bit lookup
  reg [SLOTS-1:0] complete_vec;
  integer part;
  always @(*) begin
    for (part = 0; part < SLOTS; part = part + 1)
      complete_vec[part] = (got_reg[part] & expect_reg[part]) == expect_reg[part];
  end

  wire head_known = known_reg[head];
  wire head_complete = complete_vec[head];
  wire take_pick = pick_valid_reg && known_reg[pick_slot_reg] && !(head_known && head_complete);
  wire head_go = head_known && (head_complete || force_abort) && !take_pick;
  wire write = (head_go || take_pick) && fifo_ready;
  wire [`PUD_SLOT_W-1:0] chosen = take_pick ? pick_slot_reg : head;

  // Records of the oldest job and of the URGENT pick are formed side by side,
  // and the pick between them is the last step before the FIFO and the
  // interrupt, because the lookups behind them are too deep to follow it.
  function automatic [`PUD_ERR_W-1:0] flags_of;
    input [`PUD_SLOT_W-1:0] slot;
    input forced;
    begin
      flags_of = (flags_reg[slot] | (forced ? 8'd1 << `PUD_ERR_ABORT : 8'd0) |
          (got_reg[slot][EXPECT_TB] && status_reg[slot][`PUD_TBST_ABORT] ? 8'd1 << `PUD_ERR_ABORT : 8'd0)) &
          RECORD_FLAGS;
    end
  endfunction

  function automatic [RECORD_W-1:0] record_of;
    input [`PUD_SLOT_W-1:0] slot;
    input forced;
    reg tb;
    reg [31:0] word3;
    begin
      tb                              = got_reg[slot][EXPECT_TB];
      record_of                       = {RECORD_W{1'b0}};
      record_of[15:0]                 = tag_reg[slot];
      record_of[23:16]                = flags_of(slot, forced);
      record_of[24]                   = tb && status_reg[slot][`PUD_TBST_CRC_OK];
      record_of[25]                   = tb;
      record_of[26]                   = part1_reg[slot];
      record_of[`PUD_COMP0_PREEMPTED] = preempted_reg[slot];
      record_of[`PUD_COMP0_NO_PREEMPT] = no_preempt_reg[slot];
      word3                           = 32'd0;
      word3[`PUD_COMP3_RING_INDEX]    = ring_index_reg[slot];
      if (tb) begin
        record_of[39:32] = status_reg[slot][`PUD_TBST_C];
        record_of[47:40] = status_reg[slot][`PUD_TBST_FAILED_CBS];
        record_of[53:48] = status_reg[slot][`PUD_TBST_MAX_ITERS];
        record_of[63:56] = status_reg[slot][`PUD_TBST_EARLY_STOPS];
        record_of[79:64] = status_reg[slot][`PUD_TBST_ITER_SUM];
        word3[`PUD_COMP3_CAPPED]  = gov_reg[slot][`PUD_TBGOV_CAPPED];
        word3[`PUD_COMP3_MIN_CAP] = gov_reg[slot][`PUD_TBGOV_MIN_CAP];
        word3[`PUD_COMP3_LATE]    = gov_reg[slot][`PUD_TBGOV_LATE];
      end
      record_of[127:96] = word3;
    end
  endfunction

  wire [RECORD_W-1:0] head_record_w = record_of(head, !head_complete);
  wire [RECORD_W-1:0] pick_record_w = record_of(pick_slot_reg, 1'b0);
  wire [RECORD_W-1:0] record = take_pick ? pick_record_w : head_record_w;
  wire [`PUD_ERR_W-1:0] chosen_flags = record[23:16];
  wire chosen_tb = record[25];
  wire chosen_crc_ok = take_pick ? status_reg[pick_slot_reg][`PUD_TBST_CRC_OK] : status_reg[head][`PUD_TBST_CRC_OK];
  wire chosen_late = chosen_tb && (take_pick ? gov_reg[pick_slot_reg][`PUD_TBGOV_LATE] :
      gov_reg[head][`PUD_TBGOV_LATE]);

  // URGENT pick, the first complete URGENT job above the oldest slot or else
  // from slot 0. It is registered to keep the scan off the record mux, and
  // checked against the slot table when taken, because its slot may have been
  // written meanwhile.
  function [`PUD_SLOT_W-1:0] first_slot;
    input [SLOTS-1:0] slots;
    integer index;
    begin
      first_slot = {`PUD_SLOT_W{1'b0}};
      for (index = SLOTS - 1; index >= 0; index = index - 1) begin
        if (slots[index]) first_slot = index[`PUD_SLOT_W-1:0];
      end
    end
  endfunction

  reg [SLOTS-1:0] urgent_complete;
  integer step;
  always @(*) begin
    for (step = 0; step < SLOTS; step = step + 1) begin
      urgent_complete[step] = known_reg[step] && urgent_reg[step] &&
          ((got_reg[step] & expect_reg[step]) == expect_reg[step]);
    end
  end

  wire [SLOTS-1:0] above_head = {SLOTS{1'b1}} << head << 1;
  wire [SLOTS-1:0] urgent_above = urgent_complete & above_head;

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 1'b0;
      pick_slot_reg  <= {`PUD_SLOT_W{1'b0}};
    end else begin
      pick_valid_reg <= |urgent_complete;
      pick_slot_reg  <= (|urgent_above) ? first_slot(urgent_above) : first_slot(urgent_complete);
    end
  end

  // A park event counts its job once, unless it meets the job's record
  wire park_live = park_valid && known_reg[park_slot] && !(write && chosen == park_slot);
  assign first_park = park_live && !preempted_reg[park_slot];

  // Slot table. A slot written ahead of the oldest is marked, and the oldest
  // pointer steps over it when it gets there.
  integer slot;
  always @(posedge clk) begin
    if (!rst_n) begin
      known_reg     <= {SLOTS{1'b0}};
      urgent_reg    <= {SLOTS{1'b0}};
      preempted_reg <= {SLOTS{1'b0}};
      skip_reg      <= {SLOTS{1'b0}};
      head_reg      <= {`PUD_SLOT_W{1'b0}};
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        got_reg[slot]   <= {PARTS{1'b0}};
        flags_reg[slot] <= {`PUD_ERR_W{1'b0}};
      end
    end else begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (write && chosen == slot[`PUD_SLOT_W-1:0]) begin
          known_reg[slot]     <= 1'b0;
          preempted_reg[slot] <= 1'b0;
          got_reg[slot]       <= {PARTS{1'b0}};
          flags_reg[slot]     <= {`PUD_ERR_W{1'b0}};
        end else if (job_valid && job_slot == slot[`PUD_SLOT_W-1:0]) begin
          known_reg[slot]  <= 1'b1;
          urgent_reg[slot] <= job_urgent && !job_no_preempt;
          flags_reg[slot]  <= job_flags;
          got_reg[slot]    <= {PARTS{1'b0}};
        end else if (known_reg[slot]) begin
          if (park_valid && park_slot == slot[`PUD_SLOT_W-1:0]) preempted_reg[slot] <= 1'b1;
          flags_reg[slot] <= flags_reg[slot] |
              ((ingest_err_valid && ingest_err_slot == slot[`PUD_SLOT_W-1:0]) ?
               ingest_err_flags : 8'd0) |
              ((harq_done_valid && harq_done_slot == slot[`PUD_SLOT_W-1:0]) ?
               harq_done_flags : 8'd0) |
              (uci_abort_vec[slot] ? ABORT_FLAG : 8'd0);
          got_reg[slot] <= got_reg[slot] | {
              ingest_close_valid && ingest_close_slot == slot[`PUD_SLOT_W-1:0],
              soft_done_valid && soft_done_slot == slot[`PUD_SLOT_W-1:0],
              harq_done_valid && harq_done_slot == slot[`PUD_SLOT_W-1:0],
              tb_valid && tb_slot == slot[`PUD_SLOT_W-1:0],
              uci_done_valid[2] && uci_done_slot[3*`PUD_SLOT_W-1:2*`PUD_SLOT_W] == slot[`PUD_SLOT_W-1:0],
              uci_done_valid[1] && uci_done_slot[2*`PUD_SLOT_W-1:`PUD_SLOT_W] == slot[`PUD_SLOT_W-1:0],
              uci_done_valid[0] && uci_done_slot[`PUD_SLOT_W-1:0] == slot[`PUD_SLOT_W-1:0]};
        end
      end

      // A marked slot is never known, so it cannot meet a write of the oldest
      if (write && take_pick) skip_reg[pick_slot_reg] <= 1'b1;
      if (skip_reg[head]) skip_reg[head] <= 1'b0;
      if ((write && !take_pick) || skip_reg[head]) head_reg <= head_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (job_valid) begin
      tag_reg[job_slot]        <= job_tag;
      part1_reg[job_slot]      <= job_part1;
      no_preempt_reg[job_slot] <= job_no_preempt;
      expect_reg[job_slot]     <= {job_accepted, job_expect};
      ring_index_reg[job_slot] <= job_ring_index;
    end
    if (tb_valid && known_reg[tb_slot]) begin
      status_reg[tb_slot] <= tb_status;
      gov_reg[tb_slot] <= tb_gov;
    end
  end

  // Record FIFO
  wire [RECORD_W-1:0] fifo_data;

  pud_regs_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(write),
      .s_ready(fifo_ready),
      .s_data (record),
      .m_valid(fifo_valid),
      .m_ready(pop),
      .m_data (fifo_data),
      .level  (level)
  );

  assign head_record = fifo_valid ? fifo_data : {RECORD_W{1'b0}};
  assign written = write;
  assign written_slot = chosen;
  assign written_flags = chosen_flags;
  assign written_tb = chosen_tb;
  assign written_crc_ok = chosen_crc_ok;
  assign written_late = chosen_late;

endmodule
