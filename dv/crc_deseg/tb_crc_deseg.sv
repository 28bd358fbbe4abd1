// CRC and desegmentation against the reference vectors
`include "pud_defs.vh"

module tb_crc_deseg;

  localparam MAX_BLOCKS = 4096;
  localparam MAX_BEATS = 1 << 17;
  localparam MAX_OUT = 1 << 17;
  localparam OUT_W = 92;
  localparam HDR_W = `PUD_DHDR_W + 1;
  localparam TAG_BASE = 16'h1000;
  localparam TIMEOUT = 400000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  // Ports
  reg                       s_dec_valid;
  wire                      s_dec_ready;
  reg  [    `PUD_DEC_W-1:0] s_dec_data;
  reg                       s_dec_last;
  reg  [   `PUD_DHDR_W-1:0] s_dec_hdr;
  reg                       s_dec_tid;
  wire                      m_axis_tb_tvalid;
  reg                       m_axis_tb_tready;
  wire [              63:0] m_axis_tb_tdata;
  wire [               7:0] m_axis_tb_tkeep;
  wire [`PUD_TB_USER_W-1:0] m_axis_tb_tuser;
  wire                      m_axis_tb_tlast;
  wire                      m_axis_tb_tid;
  wire                      tb_done_valid;
  wire [   `PUD_SLOT_W-1:0] tb_done_slot;
  wire [   `PUD_TBST_W-1:0] tb_done_status;
  wire [  `PUD_TBGOV_W-1:0] tb_done_gov;
  reg  [   `PUD_TIME_W-1:0] time_now;
  reg                       quiesce;
  wire                      idle;

  pud_crc_deseg dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_dec_valid     (s_dec_valid),
      .s_dec_ready     (s_dec_ready),
      .s_dec_data      (s_dec_data),
      .s_dec_last      (s_dec_last),
      .s_dec_hdr       (s_dec_hdr),
      .s_dec_tid       (s_dec_tid),
      .m_axis_tb_tvalid(m_axis_tb_tvalid),
      .m_axis_tb_tready(m_axis_tb_tready),
      .m_axis_tb_tdata (m_axis_tb_tdata),
      .m_axis_tb_tkeep (m_axis_tb_tkeep),
      .m_axis_tb_tuser (m_axis_tb_tuser),
      .m_axis_tb_tlast (m_axis_tb_tlast),
      .m_axis_tb_tid   (m_axis_tb_tid),
      .tb_done_valid   (tb_done_valid),
      .tb_done_slot    (tb_done_slot),
      .tb_done_status  (tb_done_status),
      .tb_done_gov     (tb_done_gov),
      .time_now        (time_now),
      .quiesce         (quiesce),
      .idle            (idle)
  );

  // Vectors: blocks in retire order, packets in ring order
  logic   [       HDR_W-1:0] headers                  [0:MAX_BLOCKS-1];
  logic   [            64:0] beats                    [ 0:MAX_BEATS-1];
  logic   [       OUT_W-1:0] packets                  [   0:MAX_OUT-1];
  logic   [            31:0] sizes                    [           0:5];
  logic   [            46:0] govs                     [0:MAX_BLOCKS-1];
  logic   [            15:0] job_info                 [0:MAX_BLOCKS-1];
  integer                    packet_first             [  0:MAX_BLOCKS];
  integer                    tid_jobs                 [2][$];
  integer                    num_jobs;
  integer                    num_blocks;
  integer                    num_beats;
  integer                    num_out;
  integer                    preempt_job0;
  integer                    preempt_block0;
  integer                    preempt_beat0;

  // Traffic and scoreboard state. Each TID is checked on its own, packet by
  // packet in ring order, because the two TIDs may interleave.
  integer                    errors = 0;
  integer                    cycle = 0;
  integer                    beat_index;
  integer                    block_index;
  integer                    tid_pos                  [           0:1];
  integer                    tid_beat                 [           0:1];
  integer                    tid_beats_out            [           0:1];
  integer                    packets_seen;
  integer                    aborted_packets;
  integer                    empty_aborts;
  integer                    offered_job;
  bit                        offered_job_start;
  bit                        empty_abort              [  0:MAX_BLOCKS];
  integer                    valid_percent;
  integer                    ready_percent;
  bit                        hold_input;
  bit                        checking;
  bit                        allow_abort;
  integer                    done_expected;
  integer                    done_seen;
  logic   [ `PUD_SLOT_W-1:0] done_slot_queue          [             $];
  logic   [ `PUD_TBST_W-1:0] done_status_queue        [             $];
  logic   [`PUD_TBGOV_W-1:0] done_gov_queue           [             $];
  bit                        done_partial_queue       [             $];

  // Governor: LATE is judged from our own TIME at the status beat's transfer.
  // Some status beats held by backpressure make TIME jump next to their
  // deadline (a software write), so transfers land on both sides of it.
  logic   [ `PUD_TIME_W-1:0] time_next;
  integer                    jumped_packet;
  integer                    ready_hold = 0;
  bit                        ready_force = 1'b0;
  integer                    late_count = 0;
  integer                    on_time_count = 0;
  integer                    at_deadline_count = 0;
  integer                    after_deadline_count = 0;
  integer                    wrap_count = 0;
  integer                    half_range_count = 0;

  // Preemption: packets open at the output per TID, whatever the scoreboard
  // does, and the cases reached
  bit                        out_open                 [           0:1];
  integer                    interleaved_beats = 0;
  integer                    two_aborts = 0;
  integer                    reset_with_two_open = 0;
  integer                    window_aborts;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors < 20) $error("cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic restart_traffic();
    beat_index = 0;
    block_index = 0;
    for (int tid = 0; tid < 2; tid++) begin
      tid_pos[tid] = 0;
      tid_beat[tid] = 0;
      tid_beats_out[tid] = 0;
    end
    packets_seen = 0;
    aborted_packets = 0;
    empty_aborts = 0;
    offered_job = -1;
    offered_job_start = 1'b0;
    foreach (empty_abort[job]) empty_abort[job] = 1'b0;
    s_dec_valid <= 1'b0;
    done_slot_queue.delete();
    done_status_queue.delete();
    done_gov_queue.delete();
    done_partial_queue.delete();
    jumped_packet = -1;
  endtask

  function automatic integer head_job(input integer tid);
    head_job = tid_pos[tid] < tid_jobs[tid].size() ? tid_jobs[tid][tid_pos[tid]] : -1;
  endfunction

  function automatic bit all_packets_out();
    all_packets_out = tid_pos[0] == tid_jobs[0].size() && tid_pos[1] == tid_jobs[1].size();
  endfunction

  // A governed status beat at the head is held for this cycle and 0 to 2
  // more and then taken, and TIME moves next to its deadline (a software
  // write), so that the transfer lands on both sides of it. This runs between
  // the clock edges.
  always @(negedge clk) begin
    integer mode;
    integer job;
    logic [`PUD_TIME_W-1:0] deadline;
    job = head_job(m_axis_tb_tid);
    if (rst_n && checking && m_axis_tb_tvalid && m_axis_tb_tlast && job >= 0 &&
        job != jumped_packet && govs[job][46]) begin
      jumped_packet = job;
      mode = $urandom % 4;
      deadline = govs[job][45:14];
      if (deadline < 32'h100 || deadline >= 32'hFFFFFF00) mode = 4;
      if (mode != 0) begin
        ready_hold = $urandom % 3;
        ready_force = 1'b1;
        m_axis_tb_tready = 1'b0;
        case (mode)
          3: time_now = deadline + 32'h7FFFFFFD;
          // Taken at TIME 2^32 - 1 or 0, on the other side of the wrap
          4: time_now = (deadline < 32'h100 ? 32'hFFFFFFFF : 32'h0) - 1 - ready_hold;
          default: time_now = deadline - 2;
        endcase
      end
    end
  end

  bit report_since_reset = 1'b0;
  logic [`PUD_SLOT_W+`PUD_TBST_W+`PUD_TBGOV_W-1:0] last_report;
  always @(posedge clk) if (!rst_n) report_since_reset = 1'b0;

  // Expected governor summary of the packet whose status beat was just taken
  function automatic logic [`PUD_TBGOV_W-1:0] expected_gov(input integer job);
    logic [46:0] summary;
    logic [`PUD_TIME_W-1:0] past;
    summary = govs[job];
    past = time_now - summary[45:14];
    expected_gov = '0;
    expected_gov[`PUD_TBGOV_CAPPED] = summary[7:0];
    expected_gov[`PUD_TBGOV_MIN_CAP] = summary[13:8];
    expected_gov[`PUD_TBGOV_LATE] = summary[46] && !past[31] && past != 0;
  endfunction

  task automatic count_deadline(input integer job);
    logic [46:0] summary;
    logic [`PUD_TIME_W-1:0] past;
    summary = govs[job];
    if (!summary[46]) return;
    past = time_now - summary[45:14];
    if (!past[31] && past != 0) late_count++;
    else on_time_count++;
    if (past == 0) at_deadline_count++;
    if (past == 1) after_deadline_count++;
    if (past == 32'h7FFFFFFF || past == 32'h80000000) half_range_count++;
    if ((summary[45:14] >= 32'hFFFFFF00 && time_now < 32'h100) ||
        (summary[45:14] < 32'h100 && time_now >= 32'hFFFFFF00))
      wrap_count++;
  endtask

  task automatic drive_input();
    // A job whose first beat is taken under quiesce owes an abort beat with all counts 0
    if (rst_n && s_dec_valid && s_dec_ready && offered_job_start && quiesce)
      empty_abort[offered_job] = 1'b1;

    if (s_dec_valid && !s_dec_ready) return;
    if (beat_index < num_beats && !hold_input && ($urandom % 100) < valid_percent) begin
      offered_job_start = headers[block_index][`PUD_DHDR_CB] == 0 &&
          (beat_index == 0 || beats[beat_index-1][64]);
      if (offered_job_start) offered_job = headers[block_index][`PUD_DHDR_TAG] - TAG_BASE;
      s_dec_valid <= 1'b1;
      s_dec_data  <= beats[beat_index][63:0];
      s_dec_last  <= beats[beat_index][64];
      s_dec_hdr   <= headers[block_index][`PUD_DHDR_W-1:0];
      s_dec_tid   <= headers[block_index][`PUD_DHDR_W];
      if (beats[beat_index][64]) block_index++;
      beat_index++;
    end else begin
      s_dec_valid <= 1'b0;
      s_dec_data  <= 'x;
      s_dec_hdr   <= 'x;
      s_dec_tid   <= 1'bx;
    end
  endtask

  // Output beats against the packet list; an aborted packet may end early
  task automatic score();
    integer tid;
    integer job;
    logic [OUT_W-1:0] got;
    logic [OUT_W-1:0] expect_beat;
    logic [`PUD_TBST_W-1:0] status;
    logic [`PUD_TBST_W-1:0] full_status;
    logic [`PUD_TBST_W-1:0] empty_status;
    if (!rst_n) return;

    // Between reports the outputs hold the last one, and 0 after reset
    if (!tb_done_valid) begin
      check({tb_done_slot, tb_done_status, tb_done_gov} === (report_since_reset ? last_report : '0),
            $sformatf(
            "completion outputs changed between reports: %h %h %h",
            tb_done_slot,
            tb_done_status,
            tb_done_gov
            ));
    end else begin
      last_report = {tb_done_slot, tb_done_status, tb_done_gov};
      report_since_reset = 1'b1;
    end

    if (tb_done_valid && checking) begin
      check(done_slot_queue.size() > 0, "completion without a status beat");
      if (done_slot_queue.size() > 0) begin
        check(tb_done_slot == done_slot_queue[0] && tb_done_status == done_status_queue[0],
              "completion slot or status differs from the status beat");
        if (done_partial_queue[0]) begin
          // Aborted packet: LATE exactly, counts over the blocks packed
          check(
              tb_done_gov[`PUD_TBGOV_LATE] == done_gov_queue[0][`PUD_TBGOV_LATE] &&
                  tb_done_gov[`PUD_TBGOV_CAPPED] <= done_gov_queue[0][`PUD_TBGOV_CAPPED] &&
                  (tb_done_gov[`PUD_TBGOV_MIN_CAP] == 0 ||
                   tb_done_gov[`PUD_TBGOV_MIN_CAP] >= done_gov_queue[0][`PUD_TBGOV_MIN_CAP]),
              $sformatf(
              "aborted packet governor summary %h, full job %h", tb_done_gov, done_gov_queue[0]));
        end else begin
          check(tb_done_gov == done_gov_queue[0], $sformatf(
                "governor summary %h expected %h", tb_done_gov, done_gov_queue[0]));
        end
        void'(done_slot_queue.pop_front());
        void'(done_status_queue.pop_front());
        void'(done_gov_queue.pop_front());
        void'(done_partial_queue.pop_front());
      end
      done_seen++;
    end
    if (!(m_axis_tb_tvalid && m_axis_tb_tready) || !checking) return;
    tid = m_axis_tb_tid;
    job = head_job(tid);
    got = {m_axis_tb_tid, m_axis_tb_tlast, m_axis_tb_tuser, m_axis_tb_tkeep, m_axis_tb_tdata};
    if (job < 0) begin
      check(1'b0, $sformatf("output beyond the expected packets of TID %0d", tid));
      return;
    end
    expect_beat = packets[packet_first[job]+tid_beat[tid]];
    if (m_axis_tb_tlast) begin
      done_slot_queue.push_back(job_info[job][3:0]);
      done_status_queue.push_back(m_axis_tb_tdata);
      done_gov_queue.push_back(expected_gov(job));
      done_partial_queue.push_back(m_axis_tb_tuser[`PUD_TB_USER_ABORT]);
      if (empty_abort[job]) begin
        done_gov_queue[$][`PUD_TBGOV_CAPPED]  = 0;
        done_gov_queue[$][`PUD_TBGOV_MIN_CAP] = 0;
      end
      count_deadline(job);
      done_expected++;
    end
    if (m_axis_tb_tlast && m_axis_tb_tuser[`PUD_TB_USER_ABORT]) begin
      status = m_axis_tb_tdata;
      check(allow_abort, "abort outside a quiesce");
      check(m_axis_tb_tuser[`PUD_TB_USER_STATUS] && m_axis_tb_tkeep == 8'hFF,
            "abort beat without the status flag");
      check(m_axis_tb_tuser[`PUD_TB_USER_TAG] == expect_beat[87:72], "abort beat tag");
      check(m_axis_tb_tid == job_info[job][12], "abort beat TID");
      check(status[`PUD_TBST_ABORT] && !status[`PUD_TBST_CRC_OK], "abort status bits");
      check(status[`PUD_TBST_C] == job_info[job][11:4], "abort status C");

      // Counts over part of the job never exceed those over all of it
      full_status = packets[packet_first[job+1]-1][63:0];
      check(
          status[`PUD_TBST_MAX_ITERS] <= full_status[`PUD_TBST_MAX_ITERS] &&
            status[`PUD_TBST_EARLY_STOPS] <= full_status[`PUD_TBST_EARLY_STOPS] &&
            status[`PUD_TBST_ITER_SUM] <= full_status[`PUD_TBST_ITER_SUM],
          "abort status counts");
      check(
          status[`PUD_TBST_C] == 1 ? status[`PUD_TBST_FAILED_CBS] == 0 :
            status[`PUD_TBST_FAILED_CBS] <= full_status[`PUD_TBST_FAILED_CBS],
          "abort failed count");
      check(status[`PUD_TBST_DEADLINE_STOPS] <= full_status[`PUD_TBST_DEADLINE_STOPS],
            "abort deadline stop count");
      check(status[31:30] == 0 && status[7:2] == 0, "abort status zero bits");

      // Job started under quiesce: the whole word is known
      if (empty_abort[job]) begin
        empty_status = '0;
        empty_status[`PUD_TBST_ABORT] = 1'b1;
        empty_status[`PUD_TBST_C] = job_info[job][11:4];
        check(tid_beats_out[tid] == 0,
              "data beats before the abort of a job started under quiesce");
        check(
            status === empty_status, $sformatf(
            "abort status of a job started under quiesce: got %h expected %h", status, empty_status
            ));
        empty_aborts++;
      end
      window_aborts |= 1 << tid;
      tid_beats_out[tid] = 0;
      tid_beat[tid] = 0;
      tid_pos[tid]++;
      aborted_packets++;
      packets_seen++;
      return;
    end
    if (got !== expect_beat) begin
      check(
          1'b0, $sformatf(
          "TID %0d beat %0d of job %0d: got %h expected %h", tid, tid_beat[tid], job, got, expect_beat
          ));
    end
    tid_beat[tid]++;
    tid_beats_out[tid]++;
    if (m_axis_tb_tlast) begin
      check(!empty_abort[job], "job started under quiesce was not aborted");
      tid_beats_out[tid] = 0;
      tid_beat[tid] = 0;
      tid_pos[tid]++;
      packets_seen++;
    end
  endtask

  // Open packets at the output, seen in every phase
  always @(posedge clk) begin
    if (!rst_n) begin
      out_open[0] <= 1'b0;
      out_open[1] <= 1'b0;
    end else if (m_axis_tb_tvalid && m_axis_tb_tready) begin
      if (out_open[!m_axis_tb_tid]) interleaved_beats++;
      out_open[m_axis_tb_tid] <= !m_axis_tb_tlast;
    end
  end

  // Optional trace of every transfer at the ports, for comparing two runs
  integer trace_file = 0;

  task automatic trace();
    if (trace_file == 0 || !rst_n) return;
    if (s_dec_valid && s_dec_ready)
      $fdisplay(trace_file, "%0d in %h %b", cycle, s_dec_data, s_dec_last);
    if (m_axis_tb_tvalid && m_axis_tb_tready)
      $fdisplay(
          trace_file,
          "%0d out %h %h %h %b %b",
          cycle,
          m_axis_tb_tdata,
          m_axis_tb_tkeep,
          m_axis_tb_tuser,
          m_axis_tb_tlast,
          m_axis_tb_tid
      );
    if (tb_done_valid)
      $fdisplay(trace_file, "%0d done %h %h %h", cycle, tb_done_slot, tb_done_status, tb_done_gov);
  endtask

  task automatic step();
    @(posedge clk);
    cycle++;
    trace();
    score();
    drive_input();
    time_next = time_now + 1;
    time_now <= time_next;
    if (ready_hold > 0) begin
      m_axis_tb_tready <= 1'b0;
      ready_hold--;
    end else if (ready_force) begin
      m_axis_tb_tready <= 1'b1;
      ready_force = 1'b0;
    end else begin
      m_axis_tb_tready <= ($urandom % 100) < ready_percent;
    end
  endtask

  task automatic run_all(input string phase);
    integer waited;
    waited = 0;
    while (!(all_packets_out() && beat_index == num_beats && idle && !s_dec_valid) &&
           waited < TIMEOUT) begin
      step();
      waited++;
    end
    check(all_packets_out(), $sformatf(
          "%s: %0d and %0d of %0d and %0d packets on TIDs 0 and 1",
          phase,
          tid_pos[0],
          tid_pos[1],
          tid_jobs[0].size(),
          tid_jobs[1].size()
          ));
    check(idle, $sformatf("%s: not idle at the end", phase));
    repeat (2) step();
    check(done_slot_queue.size() == 0, $sformatf("%s: completions missing", phase));
    $display("%s: %0d packets (%0d aborted, %0d of them empty) by cycle %0d", phase, packets_seen,
             aborted_packets, empty_aborts, cycle);
  endtask

  initial begin
    string  vec;
    integer block;
    integer start_cycle;
    string  trace_name;
    if (!$value$plusargs("vec=%s", vec)) vec = "build/crc_deseg/vec";
    if ($value$plusargs("trace=%s", trace_name)) trace_file = $fopen(trace_name, "w");
    $readmemh({vec, "/sizes.hex"}, sizes);
    num_jobs = sizes[0];
    num_blocks = sizes[1];
    num_beats = sizes[2];
    num_out = sizes[3];
    preempt_job0 = sizes[4];
    preempt_block0 = sizes[5];
    $readmemh({vec, "/headers.hex"}, headers);
    $readmemh({vec, "/beats.hex"}, beats);
    $readmemh({vec, "/packets.hex"}, packets);
    $readmemh({vec, "/govs.hex"}, govs);
    $readmemh({vec, "/jobs.hex"}, job_info);

    // First beat of every packet, and the jobs of each TID in ring order
    begin
      integer job;
      job = 0;
      for (int beat = 0; beat < num_out; beat++) begin
        if (beat == 0 || packets[beat-1][90]) begin
          packet_first[job] = beat;
          tid_jobs[packets[beat][91]].push_back(job);
          if (packets[beat][91] != job_info[job][12]) $fatal(1, "packet and job TIDs disagree");
          job++;
        end
      end
      packet_first[job] = num_out;
      if (job != num_jobs) $fatal(1, "vector sizes disagree");
    end

    // First beat of the preemption blocks
    block = 0;
    preempt_beat0 = 0;
    while (block < preempt_block0) begin
      if (beats[preempt_beat0][64]) block++;
      preempt_beat0++;
    end

    s_dec_valid = 1'b0;
    s_dec_data = '0;
    s_dec_last = 1'b0;
    s_dec_hdr = '0;
    s_dec_tid = 1'b0;
    m_axis_tb_tready = 1'b0;
    quiesce = 1'b0;
    time_now = 32'hFFFF0000;
    hold_input = 1'b0;
    checking = 1'b1;
    allow_abort = 1'b0;
    packets_seen = 0;
    aborted_packets = 0;
    done_expected = 0;
    done_seen = 0;
    restart_traffic();

    // Nothing is taken or offered in reset
    repeat (2) @(posedge clk);
    s_dec_valid <= 1'b1;
    s_dec_hdr <= headers[0][`PUD_DHDR_W-1:0];
    s_dec_data <= beats[0][63:0];
    s_dec_last <= beats[0][64];
    m_axis_tb_tready <= 1'b1;
    repeat (2) @(posedge clk);
    check(!s_dec_ready && !m_axis_tb_tvalid && !tb_done_valid, "handshake during reset");
    s_dec_valid <= 1'b0;
    @(posedge clk);

    // Phase 1: random gaps and backpressure
    rst_n <= 1'b1;
    valid_percent = 80;
    ready_percent = 60;
    run_all("backpressure");

    // Phase 2: reset in mid-packet, traffic from the first cycle after it
    restart_traffic();
    valid_percent = 90;
    ready_percent = 70;
    checking = 1'b0;
    repeat (1500 + $urandom % 2000) step();
    rst_n <= 1'b0;
    @(posedge clk);
    cycle++;
    restart_traffic();
    @(posedge clk);
    cycle++;
    check(!s_dec_ready && !m_axis_tb_tvalid, "handshake during reset in traffic");
    checking = 1'b1;
    rst_n <= 1'b1;
    drive_input();
    run_all("after reset");

    // Reset with a job suspended and an URGENT packet open
    restart_traffic();
    beat_index  = preempt_beat0;
    block_index = preempt_block0;
    checking = 1'b0;
    begin
      integer waited;
      waited = 0;
      while (!(out_open[0] && out_open[1]) && beat_index < num_beats && waited < TIMEOUT) begin
        step();
        waited++;
      end
    end
    check(out_open[0] && out_open[1], "no two packets open before the reset");
    if (out_open[0] && out_open[1]) reset_with_two_open++;
    repeat ($urandom % 4) step();
    rst_n <= 1'b0;
    @(posedge clk);
    cycle++;
    restart_traffic();
    @(posedge clk);
    cycle++;
    check(!s_dec_ready && !m_axis_tb_tvalid, "handshake during reset with a job suspended");
    checking = 1'b1;
    rst_n <= 1'b1;
    drive_input();
    run_all("after reset with a job suspended");

    // Reset under quiesce, first job offered in the first cycle after it
    allow_abort = 1'b1;
    hold_input  = 1'b1;
    quiesce <= 1'b1;
    rst_n   <= 1'b0;
    @(posedge clk);
    cycle++;
    restart_traffic();
    @(posedge clk);
    cycle++;
    rst_n <= 1'b1;
    hold_input = 1'b0;
    drive_input();
    begin
      integer waited;
      waited = 0;
      while (!empty_abort[0] && waited < 200) begin
        step();
        waited++;
      end
      hold_input = 1'b1;
      while (!(idle && !s_dec_valid) && waited < 400) begin
        step();
        waited++;
      end
      check(empty_abort[0], "first job after reset was not taken under quiesce");
    end
    repeat (5) step();
    quiesce <= 1'b0;
    hold_input = 1'b0;
    run_all("quiesce from reset");
    check(empty_aborts > 0, "no job was aborted before its first block");
    allow_abort = 1'b0;

    // Phase 3: quiesce windows with the decoder held off
    restart_traffic();
    allow_abort = 1'b1;
    while (beat_index < num_beats) begin
      repeat (200 + $urandom % 600) step();

      // Among the preemption blocks, half the windows wait for an URGENT
      // packet open while a job without URGENT is open or suspended
      if (beat_index >= preempt_beat0 && $urandom % 2 == 0) begin
        integer waited;
        waited = 0;
        while (!(out_open[0] && out_open[1]) && beat_index < num_beats && waited < 3000) begin
          step();
          waited++;
        end
      end
      window_aborts = 0;
      quiesce <= 1'b1;
      hold_input = ($urandom % 2) == 0;
      repeat (3) step();
      hold_input = 1'b1;
      begin
        integer waited;
        waited = 0;
        while (!(idle && !s_dec_valid) && waited < 200) begin
          step();
          waited++;
        end
        check(idle, "not idle within 200 cycles of a quiesce");
      end
      repeat (5) step();
      if (window_aborts == 3) two_aborts++;
      quiesce <= 1'b0;
      hold_input = 1'b0;
    end
    run_all("quiesce");
    check(aborted_packets > 0, "no packet was aborted");
    check(two_aborts > 0, "no quiesce closed the packets of both TIDs");

    // Phase 4: full rate
    restart_traffic();
    allow_abort   = 1'b0;
    valid_percent = 100;
    ready_percent = 100;
    start_cycle   = cycle;
    run_all("full rate");
    $display("full rate: %0d beats in %0d cycles", num_beats, cycle - start_cycle);
    check((cycle - start_cycle) <= num_beats + 4 * num_jobs + 20,
          "throughput below one beat per cycle");
    check(done_seen == done_expected, "completion count");
    check(
        late_count > 0 && on_time_count > 0 && at_deadline_count > 0 && after_deadline_count > 0 &&
            wrap_count > 0 && half_range_count > 0,
        $sformatf(
        "deadline cases not all reached: %0d late, %0d on time, %0d at, %0d one after, %0d across the wrap, %0d half the range away",
        late_count,
        on_time_count,
        at_deadline_count,
        after_deadline_count,
        wrap_count,
        half_range_count
        ));
    $display(
        "governed status beats: %0d late, %0d on time, %0d at the deadline, %0d one after, %0d across the wrap, %0d half the range away",
        late_count, on_time_count, at_deadline_count, after_deadline_count, wrap_count,
        half_range_count);
    check(interleaved_beats > 0, "the two TIDs never interleaved");
    $display("preemption: %0d jobs of %0d URGENT, %0d beats interleaved, %0d quiesce windows closed both TIDs, %0d resets with both open",
             num_jobs - preempt_job0, tid_jobs[1].size(), interleaved_beats, two_aborts,
             reset_with_two_open);

    if (errors == 0) $display("tb_crc_deseg: scoreboard clean");
    else $error("tb_crc_deseg: %0d scoreboard errors", errors);
    $finish;
  end

endmodule
