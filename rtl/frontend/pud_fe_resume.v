// Resume records of parked code blocks
//
// We note each park event in a queue of runs (slot, first block, last block),
// extending the newest run when the event continues it, and re-issue the
// scheduler command and the HARQ block record of every noted block in park
// order. The two record streams read the runs with pointers of their own, so
// each goes at its consumer's pace. A stream waits on the newest run after its
// last block, so that run can always grow, and a run leaves the queue once both
// streams have moved past it. The per-block fields are rebuilt from a per-slot
// copy of the job's fields taken when the job was pushed, so each record
// equals the first one.
`include "pud_defs.vh"

module pud_fe_resume (
    input wire clk,
    input wire rst_n,
    input wire quiesce,

    // Job fields, written when a job with UL-SCH is pushed
    input wire                     job_valid,
    input wire [  `PUD_SLOT_W-1:0] job_slot,
    input wire [  `PUD_XCMD_W-1:0] job_template,
    input wire [  `PUD_ROWS_W-1:0] job_rows0,
    input wire [  `PUD_ROWS_W-1:0] job_rows1,
    input wire [     `PUD_C_W-1:0] job_c_e0,
    input wire [  `PUD_ADDR_W-1:0] job_addr,
    input wire [`PUD_NLINES_W-1:0] job_nlines,
    input wire                     job_combine,
    input wire                     job_harq4,

    // Park events from the scheduler
    input wire                   park_valid,
    input wire [`PUD_SLOT_W-1:0] park_slot,
    input wire [   `PUD_C_W-1:0] park_cb,

    output wire                   m_rcmd_valid,
    input  wire                   m_rcmd_ready,
    output wire [`PUD_XCMD_W-1:0] m_rcmd_data,
    output wire                   m_rblk_valid,
    input  wire                   m_rblk_ready,
    output wire [`PUD_HBLK_W-1:0] m_rblk_data,

    output wire idle
);

  localparam RUNS = `PUD_SLOTS;
  localparam RUN_W = `PUD_SLOT_W;
  localparam PTR_W = RUN_W + 1;
  localparam CMD_W = `PUD_XCMD_W + 2 * `PUD_ROWS_W + `PUD_C_W;
  localparam BLK_W = `PUD_ADDR_W + `PUD_NLINES_W + 2 + `PUD_C_W;
  localparam OUT_DEPTH = 2;
  localparam OWED_W = `PUD_SLOT_W + `PUD_C_W;

  // Run queue
  reg  [`PUD_SLOT_W-1:0] run_slot_reg  [0:RUNS-1];
  reg  [   `PUD_C_W-1:0] run_first_reg [0:RUNS-1];
  reg  [   `PUD_C_W-1:0] run_last_reg  [0:RUNS-1];
  reg  [      PTR_W-1:0] wr_ptr_reg;
  reg  [      PTR_W-1:0] cmd_head_reg;
  reg  [      PTR_W-1:0] blk_head_reg;

  wire [      RUN_W-1:0] tail = wr_ptr_reg[RUN_W-1:0] - 1'b1;

  // Both pointers stay at or before the newest run, so they meet wr_ptr_reg
  // only while the queue is empty
  wire                   runs_held = cmd_head_reg != wr_ptr_reg;

  // Resumed commands that went to an engine, less the HARQ block records
  // built. A quiesce stops new parks and the command stream, but the HARQ
  // manager still needs the block record of every resumed block whose command
  // an engine took, or its lines never come. So the block stream runs on
  // under quiesce while this count is positive, and only then are the runs
  // dropped. The scheduler takes commands with quiesce low only to send them
  // to an engine. The count takes a built record from the block stage a cycle
  // after it fires, which keeps the run queue's compares off its adder, so
  // under quiesce the stream fires at most every other cycle.
  localparam NEED_W = OWED_W + 1;

  reg signed [NEED_W-1:0] need_reg;
  reg blk_stage_valid_reg;
  wire blk_catch_up = quiesce && ((need_reg > 0) || blk_stage_valid_reg);
  wire blk_catch_fire = quiesce && (need_reg > 0) && !blk_stage_valid_reg;

  // Park events are registered first, which keeps the scheduler's decision
  // logic off the run queue
  reg                   park_valid_reg;
  reg [`PUD_SLOT_W-1:0] park_slot_reg;
  reg [   `PUD_C_W-1:0] park_cb_reg;

  always @(posedge clk) begin
    if (!rst_n) park_valid_reg <= 1'b0;
    else park_valid_reg <= park_valid && !quiesce;
  end

  always @(posedge clk) begin
    park_slot_reg <= park_slot;
    park_cb_reg   <= park_cb;
  end

  // A park that continues the newest run extends it, otherwise it opens a run
  // of its own
  wire park_take = park_valid_reg && !quiesce;
  wire extend = park_take && runs_held && (run_slot_reg[tail] == park_slot_reg) &&
      (run_last_reg[tail] + 1'b1 == park_cb_reg);
  wire open_run = park_take && !extend;

  always @(posedge clk) begin
    if (open_run) begin
      run_slot_reg[wr_ptr_reg[RUN_W-1:0]]  <= park_slot_reg;
      run_first_reg[wr_ptr_reg[RUN_W-1:0]] <= park_cb_reg;
      run_last_reg[wr_ptr_reg[RUN_W-1:0]]  <= park_cb_reg;
    end
    if (extend) run_last_reg[tail] <= park_cb_reg;
  end

  // Record streams: a read of the run queue and the slot table, then the
  // record, then a small output queue
  wire [ `PUD_SLOT_W-1:0] cmd_slot;
  wire [    `PUD_C_W-1:0] cmd_cb;
  wire                    cmd_fire;
  wire [ `PUD_SLOT_W-1:0] blk_slot;
  wire [    `PUD_C_W-1:0] blk_cb;
  wire                    blk_fire;

  reg                     cmd_fresh_reg;
  reg  [    `PUD_C_W-1:0] cmd_cb_reg;
  reg                     blk_fresh_reg;
  reg  [    `PUD_C_W-1:0] blk_cb_reg;

  wire [       RUN_W-1:0] cmd_run = cmd_head_reg[RUN_W-1:0];
  wire [       RUN_W-1:0] blk_run = blk_head_reg[RUN_W-1:0];

  assign cmd_slot = run_slot_reg[cmd_run];
  assign cmd_cb   = cmd_fresh_reg ? run_first_reg[cmd_run] : cmd_cb_reg;
  assign blk_slot = run_slot_reg[blk_run];
  assign blk_cb   = blk_fresh_reg ? run_first_reg[blk_run] : blk_cb_reg;

  // A stream has a block while its next block is within its run. It moves to
  // the next run once its own run is done and no longer the newest.
  wire cmd_pending = (cmd_head_reg != wr_ptr_reg) && (cmd_cb <= run_last_reg[cmd_run]);
  wire blk_pending = (blk_head_reg != wr_ptr_reg) && (blk_cb <= run_last_reg[blk_run]);
  wire cmd_next = (cmd_head_reg != wr_ptr_reg) && !cmd_pending && (cmd_head_reg + 1'b1 != wr_ptr_reg);
  wire blk_next = (blk_head_reg != wr_ptr_reg) && !blk_pending && (blk_head_reg + 1'b1 != wr_ptr_reg);

  always @(posedge clk) begin
    if (!rst_n || (quiesce && !blk_catch_up)) begin
      wr_ptr_reg    <= {PTR_W{1'b0}};
      cmd_head_reg  <= {PTR_W{1'b0}};
      blk_head_reg  <= {PTR_W{1'b0}};
      cmd_fresh_reg <= 1'b1;
      blk_fresh_reg <= 1'b1;
    end else begin
      if (open_run) wr_ptr_reg <= wr_ptr_reg + 1'b1;
      if (cmd_fire) cmd_fresh_reg <= 1'b0;
      if (blk_fire) blk_fresh_reg <= 1'b0;
      if (cmd_next) begin
        cmd_head_reg  <= cmd_head_reg + 1'b1;
        cmd_fresh_reg <= 1'b1;
      end
      if (blk_next) begin
        blk_head_reg  <= blk_head_reg + 1'b1;
        blk_fresh_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (cmd_fire) cmd_cb_reg <= cmd_cb + 1'b1;
    if (blk_fire) blk_cb_reg <= blk_cb + 1'b1;
  end

  // Slot tables
  wire [CMD_W-1:0] cmd_entry;
  wire [BLK_W-1:0] blk_entry;

  pud_ram_1r1w #(
      .DEPTH(`PUD_SLOTS),
      .WIDTH(CMD_W)
  ) u_cmd_table (
      .clk    (clk),
      .wr_en  (job_valid),
      .wr_addr(job_slot),
      .wr_data({job_template, job_rows0, job_rows1, job_c_e0}),
      .rd_en  (cmd_fire),
      .rd_addr(cmd_slot),
      .rd_data(cmd_entry)
  );

  pud_ram_1r1w #(
      .DEPTH(`PUD_SLOTS),
      .WIDTH(BLK_W)
  ) u_blk_table (
      .clk    (clk),
      .wr_en  (job_valid),
      .wr_addr(job_slot),
      .wr_data({job_addr, job_nlines, job_combine, job_harq4, job_template[`PUD_ECMD_C]}),
      .rd_en  (blk_fire),
      .rd_addr(blk_slot),
      .rd_data(blk_entry)
  );

  // Block stage
  reg                     cmd_stage_valid_reg;
  reg [  `PUD_SLOT_W-1:0] cmd_stage_slot_reg;
  reg [     `PUD_C_W-1:0] cmd_stage_cb_reg;
  reg [  `PUD_SLOT_W-1:0] blk_stage_slot_reg;
  reg [     `PUD_C_W-1:0] blk_stage_cb_reg;
  reg [     `PUD_C_W+4:0] blk_stage_cb25_reg;

  wire [$clog2(OUT_DEPTH+1)-1:0] cmd_level;
  wire [$clog2(OUT_DEPTH+1)-1:0] blk_level;

  wire cmd_room = ({1'b0, cmd_level} + {1'b0, cmd_stage_valid_reg}) < OUT_DEPTH;
  wire blk_room = ({1'b0, blk_level} + {1'b0, blk_stage_valid_reg}) < OUT_DEPTH;

  assign cmd_fire = !quiesce && cmd_pending && cmd_room;
  assign blk_fire = (!quiesce || blk_catch_fire) && blk_pending && blk_room;

  wire cmd_sent = m_rcmd_valid && m_rcmd_ready && !quiesce;

  // The scheduler's ready comes late, so it only picks one of two counts
  // formed ahead. The sums are kept, or synthesis moves the ready back into
  // the adder as a carry.
  (* keep *) wire signed [NEED_W-1:0] need_stay = need_reg -
      $signed({{(NEED_W - 1) {1'b0}}, blk_stage_valid_reg});
  (* keep *) wire signed [NEED_W-1:0] need_up = need_stay + $signed({{(NEED_W - 1) {1'b0}}, 1'b1});

  always @(posedge clk) begin
    if (!rst_n) need_reg <= {NEED_W{1'b0}};
    else need_reg <= cmd_sent ? need_up : need_stay;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_stage_valid_reg <= 1'b0;
      blk_stage_valid_reg <= 1'b0;
    end else begin
      cmd_stage_valid_reg <= cmd_fire;
      blk_stage_valid_reg <= blk_fire;
    end
  end

  // The block's offset in the region is cb x 25600 bytes, 25 cb in units of
  // 1 KB (512 bytes with HARQ4), so it is formed here and only the add is left
  always @(posedge clk) begin
    if (cmd_fire) begin
      cmd_stage_slot_reg <= cmd_slot;
      cmd_stage_cb_reg   <= cmd_cb;
    end
    if (blk_fire) begin
      blk_stage_slot_reg <= blk_slot;
      blk_stage_cb_reg   <= blk_cb;
      blk_stage_cb25_reg <= {1'b0, blk_cb, 4'd0} + {2'd0, blk_cb, 3'd0} + {5'd0, blk_cb};
    end
  end

  // Scheduler command
  wire [`PUD_XCMD_W-1:0] cmd_template;
  wire [`PUD_ROWS_W-1:0] cmd_rows0;
  wire [`PUD_ROWS_W-1:0] cmd_rows1;
  wire [   `PUD_C_W-1:0] cmd_c_e0;

  assign {cmd_template, cmd_rows0, cmd_rows1, cmd_c_e0} = cmd_entry;

  wire [  `PUD_ROWS_W-1:0] cmd_rows = (cmd_stage_cb_reg < cmd_c_e0) ? cmd_rows0 : cmd_rows1;
  wire [`PUD_T_ITER_W-1:0] cmd_t_iter;

  pud_fe_iter_rom u_iter_rom (
      .bg    (cmd_template[`PUD_ECMD_BG]),
      .rows  (cmd_rows),
      .t_iter(cmd_t_iter)
  );

  reg [`PUD_XCMD_W-1:0] cmd_record;
  always @(*) begin
    cmd_record                   = cmd_template;
    cmd_record[`PUD_ECMD_SLOT]   = cmd_stage_slot_reg;
    cmd_record[`PUD_ECMD_CB]     = cmd_stage_cb_reg;
    cmd_record[`PUD_ECMD_ROWS]   = cmd_rows;
    cmd_record[`PUD_ECMD_T_ITER] = cmd_t_iter;
  end

  // HARQ block record
  wire [  `PUD_ADDR_W-1:0] blk_base;
  wire [`PUD_NLINES_W-1:0] blk_nlines;
  wire                     blk_combine;
  wire                     blk_harq4;
  wire [     `PUD_C_W-1:0] blk_blocks;

  assign {blk_base, blk_nlines, blk_combine, blk_harq4, blk_blocks} = blk_entry;

  wire [`PUD_ADDR_W-1:0] blk_offset = blk_harq4 ?
      {{(`PUD_ADDR_W - `PUD_C_W - 14) {1'b0}}, blk_stage_cb25_reg, 9'd0} :
      {{(`PUD_ADDR_W - `PUD_C_W - 15) {1'b0}}, blk_stage_cb25_reg, 10'd0};

  reg [`PUD_HBLK_W-1:0] blk_record;
  always @(*) begin
    blk_record                    = {`PUD_HBLK_W{1'b0}};
    blk_record[`PUD_HBLK_SLOT]    = blk_stage_slot_reg;
    blk_record[`PUD_HBLK_CB]      = blk_stage_cb_reg;
    blk_record[`PUD_HBLK_ADDR]    = blk_base + blk_offset;
    blk_record[`PUD_HBLK_NLINES]  = blk_nlines;
    blk_record[`PUD_HBLK_COMBINE] = blk_combine;
    blk_record[`PUD_HBLK_LAST_CB] = blk_stage_cb_reg == blk_blocks - 1'b1;
    blk_record[`PUD_HBLK_HARQ4]   = blk_harq4;
  end

  // Output queues
  wire unused_cmd_ready;
  wire unused_blk_ready;

  pud_fifo #(
      .WIDTH(`PUD_XCMD_W),
      .DEPTH(OUT_DEPTH)
  ) u_rcmd_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(cmd_stage_valid_reg),
      .s_ready(unused_cmd_ready),
      .s_data (cmd_record),
      .m_valid(m_rcmd_valid),
      .m_ready(m_rcmd_ready),
      .m_data (m_rcmd_data),
      .level  (cmd_level)
  );

  pud_fifo #(
      .WIDTH(`PUD_HBLK_W),
      .DEPTH(OUT_DEPTH)
  ) u_rblk_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(blk_stage_valid_reg),
      .s_ready(unused_blk_ready),
      .s_data (blk_record),
      .m_valid(m_rblk_valid),
      .m_ready(m_rblk_ready),
      .m_data (m_rblk_data),
      .level  (blk_level)
  );

  // Records owed per stream, from the park to the consumer's handshake. Idle
  // is registered from the next counts, because the run queue's compares are
  // too deep for the register file's quiesce and completion paths behind it.
  // Quiesce keeps only the records already built.
  reg  [OWED_W-1:0] cmd_owed_reg;
  reg  [OWED_W-1:0] blk_owed_reg;
  reg               idle_reg;

  // The consumers' handshakes come late, so each count and its zero test are
  // formed both ways from registers and the handshake picks one at the end.
  // Reset overrides the pick, so the queues' levels stand in for their valids.
  wire              cmd_taken = (cmd_level != 0) && m_rcmd_ready;
  wire              blk_taken = (blk_level != 0) && m_rblk_ready;
  wire [OWED_W-1:0] cmd_built = {{(OWED_W - 2) {1'b0}}, cmd_level} + {{(OWED_W - 1) {1'b0}}, cmd_stage_valid_reg};
  wire [OWED_W-1:0] blk_built = {{(OWED_W - 2) {1'b0}}, blk_level} + {{(OWED_W - 1) {1'b0}}, blk_stage_valid_reg};
  wire [OWED_W-1:0] blk_still = (quiesce && (need_reg > 0)) ? need_reg[OWED_W-1:0] : {OWED_W{1'b0}};

  (* keep *) wire [OWED_W-1:0] cmd_owed_kept = quiesce ? cmd_built :
      cmd_owed_reg + {{(OWED_W - 1) {1'b0}}, park_take};
  (* keep *) wire [OWED_W-1:0] cmd_owed_less = cmd_owed_kept - 1'b1;
  (* keep *) wire [OWED_W-1:0] blk_owed_kept = quiesce ? blk_built + blk_still :
      blk_owed_reg + {{(OWED_W - 1) {1'b0}}, park_take};
  (* keep *) wire [OWED_W-1:0] blk_owed_less = blk_owed_kept - 1'b1;

  wire              cmd_zero_kept = cmd_owed_kept == {OWED_W{1'b0}};
  wire              cmd_zero_less = cmd_owed_kept == {{(OWED_W - 1) {1'b0}}, 1'b1};
  wire              blk_zero_kept = blk_owed_kept == {OWED_W{1'b0}};
  wire              blk_zero_less = blk_owed_kept == {{(OWED_W - 1) {1'b0}}, 1'b1};
  wire              idle_base = !(park_valid && !quiesce);

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_owed_reg <= {OWED_W{1'b0}};
      blk_owed_reg <= {OWED_W{1'b0}};
      idle_reg     <= 1'b1;
    end else begin
      cmd_owed_reg <= cmd_taken ? cmd_owed_less : cmd_owed_kept;
      blk_owed_reg <= blk_taken ? blk_owed_less : blk_owed_kept;
      idle_reg     <= idle_base && (cmd_taken ? cmd_zero_less : cmd_zero_kept) &&
          (blk_taken ? blk_zero_less : blk_zero_kept);
    end
  end

  assign idle = idle_reg;

endmodule
