// Front end against the Python reference records, in a random run or a rate run,
// optionally with URGENT jobs, park events and the resume records they bring
`include "pud_defs.vh"

module tb_frontend;

  localparam MAX_JOBS = 1024;
  localparam STREAMS = 8;
  localparam REC_W = 192;
  localparam [39:0] RING_BASE = 40'h12_3456_7000 & ~40'h1ff;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  string  vec_dir;
  integer errors = 0;
  integer cycle = 0;

  // Rate run: fixed read latency, R beats back to back, consumers always ready
  bit     rate_mode = 1'b0;
  integer rate_jobs = 48;
  integer rate_skip = 8;
  integer latency = 400;
  integer cycles_per_job_max = 128;

  // URGENT run: slots freed out of order, park events from a scheduler model
  bit     free_any = 1'b0;
  bit     park_mode = 1'b0;
  bit     resume_stall = 1'b0;
  bit     rcmd_stall = 1'b0;
  integer park_blocks_half[2] = '{0, 0};

  // Ring control
  reg         enable;
  reg         quiesce;
  reg  [15:0] ring_head;
  reg  [15:0] ring_tail;
  wire        fetch_issued;
  reg         slot_free_valid;
  reg  [ 3:0] slot_free_slot;
  wire        fe_idle;

  // Descriptor master
  wire        arvalid;
  reg         arready;
  wire [ 3:0] arid;
  wire [39:0] araddr;
  wire [ 7:0] arlen;
  wire [ 2:0] arsize;
  wire [ 1:0] arburst;
  reg         rvalid;
  wire        rready;
  reg  [63:0] rdata;
  reg  [ 1:0] rresp;
  reg         rlast;

  // Record streams
  wire [STREAMS-1:0] s_valid;
  reg  [STREAMS-1:0] s_ready;
  wire [REC_W-1:0] s_data[0:STREAMS-1];

  wire [`PUD_IJOB_W-1:0] ijob_data;
  wire [`PUD_SREC_W-1:0] srec_data;
  wire [`PUD_UJOB_W-1:0] ujob_ack_data;
  wire [`PUD_UJOB_W-1:0] ujob_csi1_data;
  wire [`PUD_UJOB_W-1:0] ujob_csi2_data;
  wire [`PUD_LJOB_W-1:0] ljob_data;
  wire [`PUD_HBLK_W-1:0] hblk_data;
  wire [`PUD_XCMD_W-1:0] ecmd_data;

  assign s_data[0] = REC_W'(ijob_data);
  assign s_data[1] = REC_W'(srec_data);
  assign s_data[2] = REC_W'(ujob_ack_data);
  assign s_data[3] = REC_W'(ujob_csi1_data);
  assign s_data[4] = REC_W'(ujob_csi2_data);
  assign s_data[5] = REC_W'(ljob_data);
  assign s_data[6] = REC_W'(hblk_data);
  assign s_data[7] = REC_W'(ecmd_data);

  wire                   job_valid;
  wire [            3:0] job_slot;
  wire [           15:0] job_tag;
  wire                   job_part1;
  wire [            7:0] job_flags;
  wire [            4:0] job_expect;
  wire [           15:0] job_ring_index;
  wire                   desc_stray;
  wire                   desc_axi_err;

  reg  [            7:0] park_blocks;
  wire                   urgent_valid;
  reg                    park_valid;
  reg  [            3:0] park_slot;
  reg  [            7:0] park_cb;
  wire                   rcmd_valid;
  reg                    rcmd_ready;
  wire [`PUD_XCMD_W-1:0] rcmd_data;
  wire                   rblk_valid;
  reg                    rblk_ready;
  wire [`PUD_HBLK_W-1:0] rblk_data;
  wire                   job_urgent;
  wire                   job_no_preempt;

  pud_frontend dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .enable            (enable),
      .quiesce           (quiesce),
      .ring_base         (RING_BASE),
      .ring_head         (ring_head),
      .ring_tail         (ring_tail),
      .fetch_issued      (fetch_issued),
      .slot_free_valid   (slot_free_valid),
      .slot_free_slot    (slot_free_slot),
      .idle              (fe_idle),
      .m_axi_desc_arvalid(arvalid),
      .m_axi_desc_arready(arready),
      .m_axi_desc_arid   (arid),
      .m_axi_desc_araddr (araddr),
      .m_axi_desc_arlen  (arlen),
      .m_axi_desc_arsize (arsize),
      .m_axi_desc_arburst(arburst),
      .m_axi_desc_rvalid (rvalid),
      .m_axi_desc_rready (rready),
      .m_axi_desc_rid    (4'd0),
      .m_axi_desc_rdata  (rdata),
      .m_axi_desc_rresp  (rresp),
      .m_axi_desc_rlast  (rlast),
      .m_ijob_valid      (s_valid[0]),
      .m_ijob_ready      (s_ready[0]),
      .m_ijob_data       (ijob_data),
      .m_srec_valid      (s_valid[1]),
      .m_srec_ready      (s_ready[1]),
      .m_srec_data       (srec_data),
      .m_ujob_ack_valid  (s_valid[2]),
      .m_ujob_ack_ready  (s_ready[2]),
      .m_ujob_ack_data   (ujob_ack_data),
      .m_ujob_csi1_valid (s_valid[3]),
      .m_ujob_csi1_ready (s_ready[3]),
      .m_ujob_csi1_data  (ujob_csi1_data),
      .m_ujob_csi2_valid (s_valid[4]),
      .m_ujob_csi2_ready (s_ready[4]),
      .m_ujob_csi2_data  (ujob_csi2_data),
      .m_ljob_valid      (s_valid[5]),
      .m_ljob_ready      (s_ready[5]),
      .m_ljob_data       (ljob_data),
      .m_hblk_valid      (s_valid[6]),
      .m_hblk_ready      (s_ready[6]),
      .m_hblk_data       (hblk_data),
      .m_ecmd_valid      (s_valid[7]),
      .m_ecmd_ready      (s_ready[7]),
      .m_ecmd_data       (ecmd_data),
      .job_valid         (job_valid),
      .job_slot          (job_slot),
      .job_tag           (job_tag),
      .job_part1         (job_part1),
      .job_flags         (job_flags),
      .job_ring_index    (job_ring_index),
      .job_expect        (job_expect),
      .desc_stray        (desc_stray),
      .desc_axi_err      (desc_axi_err),
      .park_blocks       (park_blocks),
      .urgent_valid      (urgent_valid),
      .park_valid        (park_valid),
      .park_slot         (park_slot),
      .park_cb           (park_cb),
      .m_rblk_valid      (rblk_valid),
      .m_rblk_ready      (rblk_ready),
      .m_rblk_data       (rblk_data),
      .m_rcmd_valid      (rcmd_valid),
      .m_rcmd_ready      (rcmd_ready),
      .m_rcmd_data       (rcmd_data),
      .job_urgent        (job_urgent),
      .job_no_preempt    (job_no_preempt)
  );

  // Expected values
  logic   [REC_W-1:0] expected    [STREAMS][$];
  logic   [     51:0] exp_report  [$];
  logic   [REC_W-1:0] all_records [STREAMS][$];
  integer             first_record[MAX_JOBS][STREAMS];
  integer             hold_until  [MAX_JOBS];
  bit                 barrier     [MAX_JOBS];
  bit                 urgent_pulse_due[MAX_JOBS];
  bit                 urgent_pulsed[MAX_JOBS];
  integer             urgent_pulses = 0;
  integer             exp_urgent_pulses = 0;
  integer             counts      [MAX_JOBS][STREAMS];
  integer             err_beat    [MAX_JOBS];
  logic   [     63:0] memory      [$];
  integer             njobs;
  integer             reset_job;
  integer             ring_size;
  integer             consumed    [STREAMS];
  integer             cum_needed  [STREAMS];
  integer             reports_seen = 0;
  integer             report_cycle[MAX_JOBS];
  integer             strays = 0;
  integer             exp_strays = 0;
  integer             axi_errs = 0;
  integer             exp_axi_errs = 0;
  string              names       [STREAMS] = '{"ijob", "srec", "ujob_ack", "ujob_csi1",
                                               "ujob_csi2", "ljob", "hblk", "ecmd"};
  string              files       [STREAMS] = '{"ijob", "srec", "ujob0", "ujob1", "ujob2",
                                               "ljob", "hblk", "ecmd"};

  // Park events and the resume records they owe
  typedef struct {
    integer job;
    integer cb;
  } block_t;

  block_t pending_parks[$];
  block_t owed_rcmd[$];
  block_t owed_rblk[$];
  integer last_park_job = -1;
  integer last_park_cb = -1;
  integer park_job_reg;
  integer parks = 0;
  integer parks_in_stall = 0;
  integer runs_opened = 0;
  integer rcmd_taken = 0;
  integer rblk_taken = 0;
  integer quiesce_rcmd = 0;
  integer quiesce_rblk = 0;
  integer dropped_by_quiesce = 0;
  bit     quiesce_seen = 1'b0;
  bit     freed[MAX_JOBS];
  integer owed[MAX_JOBS];

  task automatic load_hex(input string path, inout logic [REC_W-1:0] q[$]);
    integer fd;
    logic [REC_W-1:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(fd, "%h", value) == 1) q.push_back(value);
    $fclose(fd);
  endtask

  initial begin
    integer fd;
    integer j;
    integer s;
    logic [REC_W-1:0] tmp[$];
    if (!$value$plusargs("vec=%s", vec_dir)) vec_dir = "build/fe/vec";
    if ($test$plusargs("rate")) rate_mode = 1'b1;
    void'($value$plusargs("rate_jobs=%d", rate_jobs));
    void'($value$plusargs("latency=%d", latency));
    void'($value$plusargs("cycles_per_job_max=%d", cycles_per_job_max));
    if ($test$plusargs("free_any")) free_any = 1'b1;
    if ($test$plusargs("park")) park_mode = 1'b1;
    for (s = 0; s < STREAMS; s = s + 1) begin
      load_hex({vec_dir, "/exp_", files[s], ".hex"}, expected[s]);
      all_records[s] = expected[s];
    end
    load_hex({vec_dir, "/exp_job.hex"}, tmp);
    foreach (tmp[i]) exp_report.push_back(tmp[i][51:0]);
    tmp.delete();
    load_hex({vec_dir, "/desc.hex"}, tmp);
    foreach (tmp[i]) memory.push_back(tmp[i][63:0]);
    fd = $fopen({vec_dir, "/params.txt"}, "r");
    if ($fscanf(fd, "%d %d %d %d %d", njobs, reset_job, ring_size, park_blocks_half[0],
                park_blocks_half[1]) != 5) $fatal(1, "params.txt");
    $fclose(fd);
    fd = $fopen({vec_dir, "/counts.txt"}, "r");
    for (j = 0; j < njobs; j = j + 1) begin
      for (s = 0; s < STREAMS; s = s + 1) begin
        void'($fscanf(fd, "%d", counts[j][s]));
        first_record[j][s] = (j == 0) ? 0 : first_record[j-1][s] + counts[j-1][s];
      end
    end
    $fclose(fd);
    fd = $fopen({vec_dir, "/hold.txt"}, "r");
    for (j = 0; j < njobs; j = j + 1) begin
      if ($fscanf(fd, "%d %d", hold_until[j], barrier[j]) != 2) $fatal(1, "hold.txt");
      urgent_pulse_due[j] = all_records[7].size() > first_record[j][7] && counts[j][7] > 0 &&
          all_records[7][first_record[j][7]][`PUD_XCMD_URGENT];
      urgent_pulsed[j] = 1'b0;
      if (urgent_pulse_due[j]) exp_urgent_pulses = exp_urgent_pulses + 1;
    end
    $fclose(fd);
    fd = $fopen({vec_dir, "/axi_err.txt"}, "r");
    for (j = 0; j < njobs; j = j + 1) begin
      void'($fscanf(fd, "%d", err_beat[j]));
      if (err_beat[j] < 64) exp_axi_errs = exp_axi_errs + 1;
    end
    $fclose(fd);
  end

  // Jobs fetched, queued and released, counted from the start of the run
  integer next_free;
  integer abs_head;
  integer tail_target;
  integer abs_tail;

  // Descriptor memory with random latency, gaps and one error beat per marked job.
  // In a rate run every burst starts exactly its latency after its address.
  integer burst_job  [$];
  integer burst_due  [$];
  integer ars_seen = 0;
  reg     memory_reset = 1'b0;
  integer stray_beats = 0;
  integer beat_count;
  reg     in_reset_fetch;
  integer ready_percent;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    arready <= rate_mode || (($urandom % 100) < 60);
    if (arvalid && arready && rst_n) begin
      if (arlen != 8'd63 || arsize != 3'd3 || arburst != 2'b01 || arid != 4'd0) begin
        $error("bad AR attributes");
        errors = errors + 1;
      end
      if ((araddr - RING_BASE) % 512 != 0) begin
        $error("misaligned descriptor address %h", araddr);
        errors = errors + 1;
      end
      if (araddr != RING_BASE + {15'd0, ring_head, 9'd0}) begin
        $error("descriptor read %0d at %h, not at RING_HEAD %0d", ars_seen, araddr, ring_head);
        errors = errors + 1;
      end
      ars_seen = ars_seen + 1;
      burst_job.push_back(abs_head);
      burst_due.push_back(cycle + latency);
    end
    if (rvalid && rready) begin
      beat_count = beat_count + 1;
      if (rlast) begin
        void'(burst_job.pop_front());
        void'(burst_due.pop_front());
        beat_count = 0;
      end
    end
    if (memory_reset) begin
      // The interconnect is reset together with the block
      burst_job.delete();
      burst_due.delete();
      beat_count = 0;
      rvalid <= 1'b0;
    end else if (stray_beats > 0) begin
      rvalid <= 1'b1;
      rdata  <= 64'hdead_beef_0bad_f00d;
      rresp  <= 2'b00;
      rlast  <= stray_beats == 1;
      if (rvalid && rready) begin
        stray_beats = stray_beats - 1;
        if (stray_beats == 0) rvalid <= 1'b0;
      end
    end else if (!rvalid || rready) begin
      if (burst_job.size() > 0 && (rate_mode ? (cycle >= burst_due[0] - 1) : ($urandom % 100) < 70)) begin
        rvalid <= 1'b1;
        rdata  <= memory[burst_job[0]*64+beat_count];
        rresp  <= (err_beat[burst_job[0]] == beat_count) ? 2'b10 : 2'b00;
        rlast  <= beat_count == 63;
      end else begin
        rvalid <= 1'b0;
      end
    end
  end

  // Cycle watchdog, far above the longest run
  localparam WATCHDOG_CYCLES = 2000000;
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
  end

  // Record consumers, with the scheduler model's park decisions on ecmd
  always @(posedge clk) begin
    integer s;
    integer job;
    integer cb;
    integer percent;
    if (rst_n && s_valid[7]) begin
      job = ecmd_owner(consumed[7]);
      if (job < njobs && consumed[7] == first_record[job][7] && urgent_pulse_due[job] &&
          !urgent_pulsed[job] && !urgent_valid) begin
        $error("ecmd of URGENT job %0d offered before its urgent_valid", job);
        errors = errors + 1;
      end
    end
    if (rst_n && park_mode && s_valid[7] && s_ready[7] && !quiesce) begin
      job = ecmd_owner(consumed[7]);
      cb = consumed[7] - first_record[job][7];
      percent = (resume_stall || rcmd_stall) ? 100 : (job == last_park_job && cb == last_park_cb + 1) ? 85 : 25;
      if (!all_records[7][consumed[7]][`PUD_XCMD_URGENT] && ($urandom % 100) < percent) begin
        pending_parks.push_back('{job: job, cb: cb});
        owed[job] = owed[job] + 1;
        if (!(job == last_park_job && cb == last_park_cb + 1)) runs_opened = runs_opened + 1;
        last_park_job = job;
        last_park_cb  = cb;
      end
    end
    for (s = 0; s < STREAMS; s = s + 1) begin
      s_ready[s] <= ($urandom % 100) < ready_percent;
      if (rst_n && s_valid[s] && s_ready[s]) begin
        if (expected[s].size() == 0) begin
          $error("%s: unexpected record %h", names[s], s_data[s]);
          errors = errors + 1;
        end else begin
          if (s_data[s] !== expected[s][0]) begin
            $error("%s record %0d: got %h expected %h", names[s], consumed[s], s_data[s],
                   expected[s][0]);
            errors = errors + 1;
          end
          void'(expected[s].pop_front());
        end
        consumed[s] = consumed[s] + 1;
      end
    end
    if (rst_n && job_valid) begin
      if (exp_report.size() == 0 ||
          {job_no_preempt, job_urgent, job_ring_index, job_expect, job_flags, job_part1, job_tag,
           job_slot} !== exp_report[0]) begin
        $error("job report %0d: got %h expected %h", reports_seen,
               {job_no_preempt, job_urgent, job_ring_index, job_expect, job_flags, job_part1, job_tag,
                job_slot}, exp_report[0]);
        errors = errors + 1;
      end
      if (exp_report.size() > 0) void'(exp_report.pop_front());
      if (reports_seen < MAX_JOBS) report_cycle[reports_seen] = cycle;
      reports_seen = reports_seen + 1;
    end
    if (rst_n && desc_stray) strays = strays + 1;
    if (rst_n && desc_axi_err) axi_errs = axi_errs + 1;
  end

  // Ring indices from the jobs fetched and the jobs queued. Software keeps at
  // most RING_SIZE - 1 descriptors ahead of the oldest job not complete, so
  // the ring wraps without ever reading as empty while jobs are queued. A job
  // whose region decision depends on the jobs ahead of it is posted only once
  // every job more than 15 places before it is complete, so that exactly the
  // 15 jobs before it can be in flight.
  always_comb begin
    integer job;
    abs_tail = (tail_target < next_free + ring_size - 1) ? tail_target : next_free + ring_size - 1;
    for (job = abs_head; job < abs_tail; job = job + 1) begin
      if (barrier[job] && next_free < job - 15) abs_tail = job;
    end
    ring_head = 16'(abs_head % ring_size);
    ring_tail = 16'(abs_tail % ring_size);
  end

  // Slot release once a job's records are all taken, in job order or, with
  // free_any, in any order. A job is held while a later job's region decision
  // needs it in flight, and while it has parked blocks not yet resumed.
  bit     hold_free = 1'b0;

  function automatic bit job_drained(input integer job);
    integer s;
    job_drained = reports_seen > job;
    for (s = 0; s < STREAMS; s = s + 1) begin
      if (consumed[s] < first_record[job][s] + counts[job][s]) job_drained = 0;
    end
  endfunction

  function automatic bit job_releasable(input integer job);
    job_releasable = job < njobs && !freed[job] && job_drained(job) && reports_seen > hold_until[job] &&
        owed[job] == 0;
  endfunction

  // Phase 1 ends when every job is complete, or only waits for its resume records
  function automatic bit phase1_done();
    integer job;
    phase1_done = 1'b1;
    for (job = 0; job < reset_job; job = job + 1) begin
      if (!freed[job] && !(park_mode && job_drained(job) && owed[job] > 0)) phase1_done = 1'b0;
    end
  endfunction

  function automatic integer job_slot_of(input integer job);
    job_slot_of = ((job < reset_job) ? job : job - reset_job) % 16;
  endfunction

  always @(posedge clk) begin
    integer pick;
    integer offset;
    integer start;
    slot_free_valid <= 1'b0;
    if (rst_n) begin
      if (fetch_issued) abs_head <= abs_head + 1;
      if (!hold_free && (rate_mode || ($urandom % 4) == 0)) begin
        pick = -1;
        if (free_any) begin
          start = $urandom % 16;
          for (offset = 0; offset < 16 && pick < 0; offset = offset + 1) begin
            if (job_releasable(next_free + (start + offset) % 16)) pick = next_free + (start + offset) % 16;
          end
        end else if (job_releasable(next_free)) begin
          pick = next_free;
        end
        if (pick >= 0) begin
          slot_free_valid <= 1'b1;
          slot_free_slot  <= 4'(job_slot_of(pick));
          freed[pick] = 1'b1;
          while (next_free < njobs && freed[next_free]) next_free = next_free + 1;
        end
      end
    end
  end

  // Scheduler model: each block of a job without URGENT taken from ecmd may
  // park, mostly in runs, and its park event follows at a random time. Every
  // event owes the block's ecmd record on rcmd and its hblk record on rblk.

  function automatic integer ecmd_owner(input integer index);
    integer job;
    job = 0;
    while (job < njobs && index >= first_record[job][7] + counts[job][7]) job = job + 1;
    ecmd_owner = job;
  endfunction

  task automatic drop_owed(inout block_t list[$]);
    foreach (list[i]) owed[list[i].job] = owed[list[i].job] - 1;
    list.delete();
  endtask

  always @(posedge clk) begin
    block_t block;
    park_valid <= 1'b0;
    rcmd_ready <= !resume_stall && !rcmd_stall && (($urandom % 100) < ready_percent);
    rblk_ready <= !resume_stall && (rcmd_stall || (($urandom % 100) < ready_percent));
    if (!rst_n) begin
      drop_owed(pending_parks);
      drop_owed(owed_rcmd);
      drop_owed(owed_rblk);
      last_park_job = -1;
    end else begin
      // Every record owed keeps the front end busy
      if (!quiesce && !quiesce_seen && (owed_rcmd.size() > 0 || owed_rblk.size() > 0) && fe_idle) begin
        $error("front end idle with %0d rcmd and %0d rblk records owed", owed_rcmd.size(),
               owed_rblk.size());
        errors = errors + 1;
      end

      // An event that the front end took
      if (park_valid) begin
        block.job = park_job_reg;
        block.cb = int'(park_cb);
        if (quiesce) begin
          owed[block.job] = owed[block.job] - 1;
        end else begin
          owed_rcmd.push_back(block);
          owed_rblk.push_back(block);
          owed[block.job] = owed[block.job] + 1;
        end
      end

      // Quiesce drops the runs, but records already queued may still leave
      if (quiesce && !quiesce_seen) begin
        drop_owed(pending_parks);
        quiesce_rcmd = 0;
        quiesce_rblk = 0;
      end
      if (!quiesce && quiesce_seen) begin
        dropped_by_quiesce = dropped_by_quiesce + owed_rcmd.size() + owed_rblk.size();
        drop_owed(owed_rcmd);
        drop_owed(owed_rblk);
      end
      quiesce_seen = quiesce;

      if (rcmd_valid && rcmd_ready) begin
        if (owed_rcmd.size() == 0) begin
          $error("rcmd: unexpected record %h", rcmd_data);
          errors = errors + 1;
        end else begin
          block = owed_rcmd.pop_front();
          if (REC_W'(rcmd_data) !== all_records[7][first_record[block.job][7] + block.cb]) begin
            $error("rcmd of job %0d block %0d: got %h expected %h", block.job, block.cb, rcmd_data,
                   all_records[7][first_record[block.job][7] + block.cb]);
            errors = errors + 1;
          end
          owed[block.job] = owed[block.job] - 1;
        end
        rcmd_taken = rcmd_taken + 1;
        if (quiesce) quiesce_rcmd = quiesce_rcmd + 1;
      end
      if (rblk_valid && rblk_ready) begin
        if (owed_rblk.size() == 0) begin
          $error("rblk: unexpected record %h", rblk_data);
          errors = errors + 1;
        end else begin
          block = owed_rblk.pop_front();
          if (REC_W'(rblk_data) !== all_records[6][first_record[block.job][6] + block.cb]) begin
            $error("rblk of job %0d block %0d: got %h expected %h", block.job, block.cb, rblk_data,
                   all_records[6][first_record[block.job][6] + block.cb]);
            errors = errors + 1;
          end
          owed[block.job] = owed[block.job] - 1;
        end
        rblk_taken = rblk_taken + 1;
        if (quiesce) quiesce_rblk = quiesce_rblk + 1;
      end
      if (quiesce_rcmd > 2 || quiesce_rblk > 2) begin
        $error("resume records issued under quiesce: %0d rcmd, %0d rblk", quiesce_rcmd, quiesce_rblk);
        errors = errors + 1;
        quiesce_rcmd = 0;
        quiesce_rblk = 0;
      end

      // Park events, at most one a cycle
      if (!quiesce && pending_parks.size() > 0 && ($urandom % 100) < 60) begin
        block = pending_parks.pop_front();
        park_valid <= 1'b1;
        park_slot  <= 4'(job_slot_of(block.job));
        park_cb    <= 8'(block.cb);
        park_job_reg <= block.job;
        parks = parks + 1;
        if (rcmd_stall) parks_in_stall = parks_in_stall + 1;
      end
    end
  end

  // URGENT events: one per job served as URGENT with blocks, in job order, by
  // the time its first ecmd record is offered
  integer urgent_next = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (urgent_valid) begin
        while (urgent_next < njobs && !urgent_pulse_due[urgent_next]) urgent_next = urgent_next + 1;
        if (urgent_next >= njobs) begin
          $error("urgent_valid without an URGENT job");
          errors = errors + 1;
        end else begin
          urgent_pulsed[urgent_next] = 1'b1;
          urgent_next = urgent_next + 1;
        end
        urgent_pulses = urgent_pulses + 1;
      end
    end
  end

  // Slot occupancy as seen at the ports
  integer slots_held = 0;
  integer full_cycles = 0;
  always @(posedge clk) begin
    if (!rst_n) slots_held <= 0;
    else begin
      slots_held <= slots_held + fetch_issued - slot_free_valid;
      if (slots_held == `PUD_SLOTS) full_cycles <= full_cycles + 1;
      if (fetch_issued && !slot_free_valid && slots_held >= `PUD_SLOTS) begin
        $error("fetch issued with every job slot busy");
        errors = errors + 1;
      end
    end
  end

  // Rate run: a stretch of short jobs, then a quiesce with reads outstanding
  integer ars_at_quiesce;
  integer first_report;
  integer last_report;
  real    cycles_per_job;

  task automatic run_rate();
    integer timeout;
    ready_percent = 100;
    tail_target = rate_jobs;
    // The first fetch is offered in the first cycle out of reset
    rst_n = 1'b1;

    timeout = 0;
    while (next_free < rate_jobs && timeout < 200000) begin
      @(posedge clk);
      timeout = timeout + 1;
    end
    if (reports_seen < rate_jobs) begin
      $error("rate run: %0d of %0d jobs reported", reports_seen, rate_jobs);
      errors = errors + 1;
    end else begin
      first_report = report_cycle[rate_skip];
      last_report = report_cycle[rate_jobs-1];
      cycles_per_job = real'(last_report - first_report) / real'(rate_jobs - 1 - rate_skip);
      $display("rate: %0d jobs at %0d cycles of read latency, %0.1f cycles per job (jobs %0d to %0d)",
               rate_jobs - rate_skip, latency, cycles_per_job, rate_skip, rate_jobs - 1);
      if (cycles_per_job > real'(cycles_per_job_max)) begin
        $error("rate: %0.1f cycles per job, limit %0d", cycles_per_job, cycles_per_job_max);
        errors = errors + 1;
      end
    end

    // Quiesce with at least four reads outstanding
    @(negedge clk);
    tail_target = njobs;
    timeout = 0;
    while (burst_job.size() < 4 && timeout < 10000) begin
      @(posedge clk);
      timeout = timeout + 1;
    end
    @(negedge clk);
    $display("quiesce with %0d descriptor reads outstanding", burst_job.size());
    if (burst_job.size() < 4) begin
      $error("quiesce: fewer than four reads outstanding");
      errors = errors + 1;
    end
    quiesce = 1'b1;
    // A request already raised may still be accepted
    ars_at_quiesce = ars_seen + (arvalid ? 1 : 0);
    timeout = 0;
    while (!(fe_idle && burst_job.size() == 0) && timeout < 20000) begin
      @(posedge clk);
      timeout = timeout + 1;
    end
    repeat (500) @(posedge clk);
    if (!fe_idle || ars_seen != ars_at_quiesce || reports_seen != ars_seen) begin
      $error("quiesce: idle %b, %0d reads (%0d allowed), %0d jobs reported", fe_idle, ars_seen,
             ars_at_quiesce, reports_seen);
      errors = errors + 1;
    end
    @(negedge clk);
    quiesce = 1'b0;

    timeout = 0;
    while (next_free < njobs && timeout < 200000) begin
      @(posedge clk);
      timeout = timeout + 1;
    end
    repeat (50) @(posedge clk);
  endtask

  initial begin
    integer s;
    integer timeout;
    integer forced_quiesces;
    integer forced_left;
    integer stall_start;
    integer parks_before_reset;
    rst_n = 1'b0;
    enable = 1'b1;
    quiesce = 1'b0;
    abs_head = 0;
    tail_target = 0;
    rvalid = 1'b0;
    rlast = 1'b0;
    rresp = 2'b00;
    rdata = 64'd0;
    arready = 1'b0;
    beat_count = 0;
    next_free = 0;
    park_valid = 1'b0;
    rcmd_ready = 1'b0;
    rblk_ready = 1'b0;
    park_blocks = 8'(park_blocks_half[0]);
    for (s = 0; s < MAX_JOBS; s = s + 1) begin
      freed[s] = 1'b0;
      owed[s]  = 0;
    end
    ready_percent = 70;
    for (s = 0; s < STREAMS; s = s + 1) begin
      consumed[s] = 0;
      s_ready[s] = 1'b0;
    end
    #1;
    repeat (5) @(posedge clk);
    if (rate_mode) begin
      run_rate();
    end else begin
      tail_target = reset_job;
      // The first fetch is offered in the first cycle out of reset
      rst_n = 1'b1;

      // Phase 1 with a stretch of heavy backpressure. With park events the
      // last jobs park every block and no resume record is taken, so the
      // reset below comes with records owed.
      timeout = 0;
      while (!phase1_done() && timeout < 400000) begin
        @(posedge clk);
        timeout = timeout + 1;
        ready_percent = (timeout % 20000 < 6000) ? 10 : 70;
        if (park_mode && next_free >= reset_job - 8) resume_stall = 1'b1;
      end
      if (park_mode) begin
        wait (pending_parks.size() == 0);
        repeat (5) @(posedge clk);
        $display("phase 1 ends with %0d rcmd and %0d rblk records owed", owed_rcmd.size(),
                 owed_rblk.size());
        if (owed_rcmd.size() == 0 || fe_idle) begin
          $error("phase 1: no resume record owed (%0d), or the front end idle (%b)", owed_rcmd.size(),
                 fe_idle);
          errors = errors + 1;
        end
      end else if (!fe_idle) begin
        $error("front end not idle after phase 1");
        errors = errors + 1;
      end

      // Responses that match no request are dropped and counted
      @(negedge clk);
      stray_beats = 5;
      exp_strays = 5;
      wait (stray_beats == 0);
      repeat (5) @(posedge clk);

      // Reset, with the memory, once a few reads are outstanding and the oldest streams in
      @(negedge clk);
      tail_target = njobs;
      wait (burst_job.size() >= 3 && beat_count >= 20);
      @(negedge clk);
      $display("reset with %0d descriptor reads outstanding", burst_job.size());
      rst_n = 1'b0;
      memory_reset = 1'b1;
      repeat (3) @(posedge clk);
      memory_reset = 1'b0;
      abs_head = reset_job;
      for (s = 0; s < reset_job; s = s + 1) freed[s] = 1'b1;
      next_free = reset_job;
      resume_stall = 1'b0;
      park_blocks = 8'(park_blocks_half[1]);
      @(negedge clk);
      rst_n = 1'b1;

      // Slots are held after the reset until the queue has been full for a while
      hold_free = 1'b1;
      timeout = 0;
      forced_quiesces = 0;
      forced_left = 0;
      stall_start = -1;
      parks_before_reset = parks;
      while (next_free < njobs && timeout < 600000) begin
        @(posedge clk);
        timeout = timeout + 1;
        if (hold_free && (full_cycles >= 200 || timeout >= 40000)) hold_free = 1'b0;
        ready_percent = (timeout % 15000 < 3000) ? 5 : 80;
        // Fetches pause while quiescing or disabled, and the bound checker flags any that start
        // With park events, three more quiesces come while records are owed
        if (park_mode && !rcmd_stall && forced_quiesces < 3 && forced_left == 0 && owed_rcmd.size() >= 3) begin
          forced_left = 300;
          forced_quiesces = forced_quiesces + 1;
        end
        if (forced_left > 0) forced_left = forced_left - 1;
        // A stretch in which rcmd is held and rblk always taken, with every
        // block parked, so the rblk stream waits at the end of the newest run
        if (park_mode && stall_start < 0 && parks > parks_before_reset && !quiesce) stall_start = timeout;
        rcmd_stall = stall_start >= 0 && parks_in_stall < 40 && timeout < stall_start + 8000;
        // A resume record already offered is taken before QUIESCE clears
        quiesce <= (!rcmd_stall && ((timeout % 7000) >= 6000 || forced_left > 0)) ||
            (quiesce && (rcmd_valid || rblk_valid));
        enable <= (timeout % 11000) < 10000;
      end
      while (rcmd_valid || rblk_valid) @(posedge clk);
      quiesce <= 1'b0;
      enable <= 1'b1;
      repeat (50) @(posedge clk);
    end

    for (s = 0; s < STREAMS; s = s + 1) begin
      if (expected[s].size() != 0) begin
        $error("%s: %0d records never arrived", names[s], expected[s].size());
        errors = errors + 1;
      end
    end
    if (exp_report.size() != 0) begin
      $error("%0d job reports never arrived", exp_report.size());
      errors = errors + 1;
    end
    if (urgent_pulses != exp_urgent_pulses) begin
      $error("urgent_valid %0d times, expected %0d", urgent_pulses, exp_urgent_pulses);
      errors = errors + 1;
    end
    if (pending_parks.size() != 0 || owed_rcmd.size() != 0 || owed_rblk.size() != 0) begin
      $error("park events left: %0d pending, %0d rcmd and %0d rblk records owed", pending_parks.size(),
             owed_rcmd.size(), owed_rblk.size());
      errors = errors + 1;
    end
    if (park_mode) begin
      $display("%0d park events in %0d runs, %0d rcmd and %0d rblk records taken, %0d dropped by quiesce",
               parks, runs_opened, rcmd_taken, rblk_taken, dropped_by_quiesce);
      $display("%0d park events while rcmd was held", parks_in_stall);
      if (rcmd_taken == 0 || rblk_taken == 0 || dropped_by_quiesce == 0) begin
        $error("park run: no resume record, or no quiesce with records owed");
        errors = errors + 1;
      end
    end
    if (strays != exp_strays) begin
      $error("strays %0d, expected %0d", strays, exp_strays);
      errors = errors + 1;
    end
    if (axi_errs != exp_axi_errs) begin
      $error("AXI error beats %0d, expected %0d", axi_errs, exp_axi_errs);
      errors = errors + 1;
    end
    if (!fe_idle) begin
      $error("front end not idle at the end");
      errors = errors + 1;
    end
    $display("all %0d job slots busy for %0d cycles", `PUD_SLOTS, full_cycles);
    if (!rate_mode && full_cycles == 0) begin
      $error("the job slots were never all busy");
      errors = errors + 1;
    end
    if (errors == 0) $display("PASS tb_frontend: %0d jobs, %0d cycles", njobs, cycle);
    else $error("FAIL tb_frontend: %0d errors", errors);
    $finish;
  end

endmodule
