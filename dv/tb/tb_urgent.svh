// URGENT runs of tb_top: TB packets by TID, records by ring index, the
// preemption rules and the latency bound

  localparam REG_PARK_BASE_LO = 12'h094;
  localparam REG_PARK_BASE_HI = 12'h098;
  localparam REG_PARK_BLOCKS = 12'h09C;
  localparam REG_STAT_PREEMPT = 12'h0A0;
  localparam REG_STAT_PARKED = 12'h0A4;
  localparam REG_STAT_RESUMED = 12'h0A8;
  localparam COMP0_PREEMPTED = 27;
  localparam COMP0_NO_PREEMPT = 28;
  localparam PARK_SLOT_LINES = 800;
  localparam TID_FREE = 15;
  localparam DESC_URGENT_BIT = 25;
  localparam SINK_ORDER_TID = 1;
  localparam SINK_ORDER_TAG = 2;

  // preempt.txt: URGENT, and whether each job is served as URGENT, its TID
  // and NO_PREEMPT, each 0, 1 or TID_FREE
  bit urgent_run = 1'b0;
  int job_urgent[$];
  int job_served[$];
  int job_tid[$];
  int job_no_preempt[$];

  // timing.txt: T_in at 16 and 8 lanes and T_blk of each job
  longint job_t_in16[$];
  longint job_t_in8[$];
  longint job_t_blk[$];

  // Park ring, from job.txt unless a plusarg gives it
  logic [`PUD_ADDR_W-1:0] park_base = '0;
  int park_blocks = 0;

  // Staged posts: jobs from post_first on once post_first records are
  // popped, or from each post_jobs entry on once its post_beats LLR beats
  // are taken
  int post_first = 0;
  int post_jobs[$];
  int post_beats[$];
  int post_records[$];
  int post_stage = 0;
  int first_tail;
  bit rest_posted = 1'b1;
  bit urgent_llr_held = 1'b0;
  longint post_cycle[$];

  // Records taken since the last reset, by job
  bit record_taken[$];
  bit record_preempted[$];
  bit record_served_urgent[$];
  bit must_serve_urgent[$];
  int record_sequence[$];

  // Latency of the preemption target: the URGENT job alone, the long job and
  // the URGENT job behind it, and the T_blk that a run without URGENT must
  // miss the bound by
  int latency_alone = -1;
  int latency_long = -1;
  int latency_urgent = -1;
  int latency_miss = -1;
  int expect_preempted[$];

  // With +read_overlap=J,K the run must have HARQ reads of job J's regions
  // and of job K's regions outstanding in one cycle at least once
  int overlap_first = -1;
  int overlap_second = -1;
  longint overlap_cycles = 0;
  int read_job_of_id[2**`PUD_HARQ_ID_W];
  int reads_of_job[int];

  function automatic int region_job(input logic [`PUD_ADDR_W-1:0] addr);
    for (int j = 0; j < jobs; j++) begin
      logic [`PUD_ADDR_W-1:0] base;
      longint size;
      if (!has_tb(j)) continue;
      base = `PUD_ADDR_W'({desc_word(j, 4)[7:0], desc_word(j, 3)[31:9], 9'h0} +
                          longint'(desc_word(j, 2)[31:28]) * longint'({desc_word(j, 5)[31:9], 9'h0}));
      size = longint'(comp_words[4*j+1][7:0]) * (desc_word(j, 0)[21] ? 12800 : 25600);
      if (addr >= base && longint'(addr - base) < size) return j;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (read_job_of_id[i]) read_job_of_id[i] = -1;
      reads_of_job.delete();
    end else if (overlap_first >= 0) begin
      if (m_axi_harq_arvalid && m_axi_harq_arready) begin
        int j;
        j = region_job(m_axi_harq_araddr);
        read_job_of_id[m_axi_harq_arid] = j;
        if (j >= 0) reads_of_job[j] = reads_of_job.exists(j) ? reads_of_job[j] + 1 : 1;
      end
      if (m_axi_harq_rvalid && m_axi_harq_rready && m_axi_harq_rlast &&
          read_job_of_id[m_axi_harq_rid] >= 0) begin
        reads_of_job[read_job_of_id[m_axi_harq_rid]]--;
        read_job_of_id[m_axi_harq_rid] = -1;
      end
      if (reads_of_job.exists(overlap_first) && reads_of_job[overlap_first] > 0 &&
          reads_of_job.exists(overlap_second) && reads_of_job[overlap_second] > 0)
        overlap_cycles++;
    end
  end

  // Changes of irq, to time a record's entry into the FIFO
  longint irq_change_cycle[$];
  bit irq_change_level[$];
  bit urgent_irq_last = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      urgent_irq_last <= 1'b0;
    end else begin
      if (irq !== urgent_irq_last) begin
        irq_change_cycle.push_back(cycle);
        irq_change_level.push_back(irq);
      end
      urgent_irq_last <= irq;
    end
  end

  // With a staged post the LLR source stops after the last beat of the jobs
  // posted first, until the rest are posted
  always @(negedge clk) begin
    if (post_first > 0 && !rest_posted && !urgent_llr_held &&
        post_first < u_llr.job_first_beat.size() && s_axis_llr_tvalid &&
        u_llr.index == u_llr.job_first_beat[post_first] - 1) begin
      llr_enable = 1'b0;
      urgent_llr_held = 1'b1;
    end
  end

  function automatic void urgent_read_options();
    int fd;
    string line;
    string key;
    longint value;
    fd = $fopen(path("job.txt"), "r");
    if (fd == 0) return;
    while ($fgets(line, fd) > 0) begin
      if (line.len() == 0 || line.getc(0) == "#") continue;
      if ($sscanf(line, "%s %h", key, value) != 2) continue;
      case (key)
        "park_base": park_base = `PUD_ADDR_W'(value);
        "park_blocks": park_blocks = int'(value);
        "post_after_records": post_first = int'(value);
        "post_at_job": begin
          post_jobs.push_back(int'(value));
          post_beats.push_back(-1);
          post_records.push_back(-1);
        end
        "post_at_beat16": if (LLR_LANES == 16) post_beats[post_beats.size()-1] = int'(value);
        "post_at_beat8": if (LLR_LANES == 8) post_beats[post_beats.size()-1] = int'(value);
        "post_after_record": post_records[post_records.size()-1] = int'(value);
        default: ;
      endcase
    end
    $fclose(fd);
  endfunction

  function automatic void urgent_read_files();
    int fd;
    int urgent, served, tid, no_preempt;
    longint t_in16, t_in8, t_blk;
    job_urgent.delete();
    job_served.delete();
    job_tid.delete();
    job_no_preempt.delete();
    fd = $fopen(path("preempt.txt"), "r");
    if (fd != 0) begin
      urgent_run = 1'b1;
      while ($fscanf(fd, "%h %h %h %h", urgent, served, tid, no_preempt) == 4) begin
        job_urgent.push_back(urgent);
        job_served.push_back(served);
        job_tid.push_back(tid);
        job_no_preempt.push_back(no_preempt);
      end
      $fclose(fd);
      if (job_urgent.size() != jobs) $fatal(1, "preempt.txt gives %0d jobs of %0d", job_urgent.size(), jobs);
    end else begin
      for (int j = 0; j < jobs; j++) begin
        if (desc_word(j, 6)[DESC_URGENT_BIT]) $fatal(1, "job %0d has URGENT, but the vectors have no preempt.txt", j);
        job_urgent.push_back(0);
        job_served.push_back(0);
        job_tid.push_back(0);
        job_no_preempt.push_back(0);
      end
    end
    fd = $fopen(path("timing.txt"), "r");
    if (fd != 0) begin
      while ($fscanf(fd, "%h %h %h", t_in16, t_in8, t_blk) == 3) begin
        job_t_in16.push_back(t_in16);
        job_t_in8.push_back(t_in8);
        job_t_blk.push_back(t_blk);
      end
      $fclose(fd);
    end
  endfunction

  // The park ring must lie in the HARQ memory model clear of every region of
  // the run, and its lines then belong to the run
  function automatic void urgent_own_park_ring();
    for (int line = 0; line < park_blocks * PARK_SLOT_LINES; line++) begin
      logic [`PUD_ADDR_W-1:0] address;
      address = park_base + `PUD_ADDR_W'(32 * line);
      if (harq_owned.exists(address)) begin
        errors++;
        $error("the park ring at %h meets line %h of a HARQ region", park_base, address);
        return;
      end
      harq_owned[address] = 1'b1;
    end
  endfunction

  task automatic urgent_load_vectors();
    string text;
    longint values[$];
    int class_of_tag[int];
    urgent_read_options();
    urgent_read_files();
    void'($value$plusargs("park_base=%h", park_base));
    void'($value$plusargs("park_blocks=%d", park_blocks));
    if (park_base[8:0] != 0) $fatal(1, "the park ring base %h is not 512-byte aligned", park_base);
    if (park_blocks > 255) $fatal(1, "PARK_BLOCKS %0d does not fit its 8 bits", park_blocks);
    if (urgent_run) urgent_own_park_ring();
    if ($value$plusargs("latency_jobs=%s", text)) begin
      parse_list("latency_jobs", text, values);
      if (values.size() != 3 || values[2] >= jobs || values[1] >= job_t_blk.size())
        $fatal(1, "+latency_jobs=%s needs the alone, long and URGENT job of the run", text);
      latency_alone = int'(values[0]);
      latency_long = int'(values[1]);
      latency_urgent = int'(values[2]);
    end
    void'($value$plusargs("latency_miss=%d", latency_miss));
    if ($value$plusargs("read_overlap=%s", text)) begin
      parse_list("read_overlap", text, values);
      if (values.size() != 2) $fatal(1, "+read_overlap=%s needs two jobs", text);
      overlap_first = int'(values[0]);
      overlap_second = int'(values[1]);
    end
    if ($value$plusargs("expect_preempted=%s", text)) begin
      parse_list("expect_preempted", text, values);
      foreach (values[i]) expect_preempted.push_back(int'(values[i]));
    end
    if ((post_first > 0 || post_jobs.size() > 0) && (reset_beats > 0 || ring_slots > 0))
      $fatal(1, "a staged post needs a run without reset and without +ring_slots");
    if (post_first > 0 && post_jobs.size() > 0)
      $fatal(1, "job.txt stages its posts either after the first records or job by job");
    foreach (post_jobs[i])
      if (post_jobs[i] >= jobs || (i > 0 && post_jobs[i] <= post_jobs[i-1]) ||
          (post_beats[i] < 0) == (post_records[i] < 0) || post_records[i] >= post_jobs[i])
        $fatal(1, "job.txt: each staged post needs a later job and either a beat count or an earlier job's record");
    first_tail = post_first > 0 ? post_first : post_jobs.size() > 0 ? post_jobs[0] : ring_tail;
    rest_posted = first_tail == ring_tail;
    for (int j = 0; j < jobs; j++) post_cycle.push_back(-1);
    if (urgent_run) begin
      for (int j = 0; j < jobs; j++)
        if (desc_word(j, 1)[20:0] != 0)
          class_of_tag[int'(desc_word(j, 0) & 32'hFFFF)] = job_tid[j];
      u_tb.arrange(SINK_ORDER_TID, class_of_tag);
      u_soft.arrange(SINK_ORDER_TAG, class_of_tag);
    end
    $display("URGENT jobs %0d, park ring at %h with %0d slots, first post up to job %0d",
             urgent_run ? job_urgent.sum() : 0, park_base, park_blocks, first_tail);
  endtask

  task automatic urgent_configure();
    if (!urgent_run) return;
    axil_write(REG_PARK_BASE_LO, park_base[31:0] & 32'hFFFF_FE00);
    axil_write(REG_PARK_BASE_HI, 32'(park_base[39:32]));
    axil_write(REG_PARK_BLOCKS, park_blocks);
  endtask

  function automatic int urgent_first_tail();
    return first_tail;
  endfunction

  function automatic void urgent_posted(input int from, input int to);
    for (int j = from; j < to; j++) post_cycle[j] = cycle;
  endfunction

  task automatic urgent_post_rest();
    axil_write(REG_RING_TAIL, ring_tail);
    urgent_posted(first_tail, jobs);
    rest_posted = 1'b1;
    $display("cycle %0d: jobs %0d to %0d posted", cycle, first_tail, jobs - 1);
    if (urgent_llr_held) llr_enable = 1'b1;
  endtask

  // A stage is due once its beats are taken or its record has been popped
  function automatic bit post_due(input int stage);
    if (post_records[stage] >= 0)
      return post_records[stage] < record_taken.size() && record_taken[post_records[stage]];
    return u_llr.transfer_cycle.size() >= post_beats[stage];
  endfunction

  task automatic urgent_poll();
    int from;
    int to;
    while (!rest_posted && post_stage < post_jobs.size() && post_due(post_stage)) begin
      from = post_jobs[post_stage];
      to = post_stage + 1 < post_jobs.size() ? post_jobs[post_stage+1] : ring_tail;
      axil_write(REG_RING_TAIL, to);
      urgent_posted(from, to);
      $display("cycle %0d: jobs %0d to %0d posted after %0d LLR beats and %0d records", cycle,
               from, to - 1, u_llr.transfer_cycle.size(), record_sequence.size());
      post_stage++;
      rest_posted = post_stage == post_jobs.size();
    end
  endtask

  task automatic urgent_after_pop(input int taken);
    if (!rest_posted && post_first > 0 && taken == post_first) urgent_post_rest();
    urgent_poll();
  endtask

  function automatic void urgent_reset();
    record_taken.delete();
    record_preempted.delete();
    record_served_urgent.delete();
    must_serve_urgent.delete();
    record_sequence.delete();
    for (int j = 0; j < jobs; j++) begin
      record_taken.push_back(1'b0);
      record_preempted.push_back(1'b0);
      record_served_urgent.push_back(1'b0);
      must_serve_urgent.push_back(1'b0);
    end
  endfunction

  // The job of a record: the oldest job not yet taken that was posted in the
  // ring slot of its RING_INDEX
  function automatic int record_job(input logic [31:0] word3);
    for (int j = 0; j < jobs; j++)
      if (!record_taken[j] && 16'(ring_slot(j)) == word3[15:0]) return j;
    return -1;
  endfunction

  function automatic bit has_tb(input int job);
    return desc_word(job, 1)[20:0] != 0 && !desc_word(job, 0)[16] && 4 * job < comp_words.size() &&
        comp_words[4*job][25];
  endfunction

  // Checks of a record taken in an URGENT run; returns its job
  function automatic int urgent_take_record(input logic [31:0] record[4], input logic [31:0] irq_status,
                                            input bit fresh);
    int job;
    int tag;
    bit flagged;
    logic [31:0] free_bits;
    job = record_job(record[3]);
    if (job < 0) begin
      errors++;
      $error("completion record %h %h %h %h carries ring index %0d, which no job in flight was posted in",
             record[0], record[1], record[2], record[3], record[3][15:0]);
      return -1;
    end
    tag = int'(desc_word(job, 0) & 32'hFFFF);
    check_record_index(job, record[3]);
    check_soft_before_record(job);

    // Every field as the model gives it, except PREEMPTED and a free NO_PREEMPT
    free_bits = 32'h1 << COMP0_PREEMPTED;
    if (job_no_preempt[job] == TID_FREE) free_bits |= 32'h1 << COMP0_NO_PREEMPT;
    for (int w = 0; w < 4; w++) begin
      logic [31:0] mask;
      mask = gov_record_mask(job, w) & (w == 0 ? ~free_bits : '1);
      if ((record[w] & mask) !== (expected_record(job, w) & mask)) begin
        errors++;
        $error("completion of job %0d word %0d: got %h, expected %h", job, w, record[w],
               expected_record(job, w));
      end
    end

    // A free NO_PREEMPT must agree with the TID that the TB packet went on
    if (job_urgent[job] && job_no_preempt[job] == TID_FREE && has_tb(job) &&
        u_tb.lane_tag.exists(tag) && record[0][COMP0_NO_PREEMPT] !== (u_tb.lane_tag[tag] == 0)) begin
      errors++;
      $error("completion of job %0d: NO_PREEMPT %b, but its TB packet went on TID %0d", job,
             record[0][COMP0_NO_PREEMPT], u_tb.lane_tag[tag]);
    end
    if (!job_urgent[job] && record[0][COMP0_NO_PREEMPT]) begin
      errors++;
      $error("completion of job %0d without URGENT carries NO_PREEMPT", job);
    end

    // Records of jobs served without URGENT keep ring order among themselves.
    // The record of a job with code blocks shows how it was served, and one
    // without them is taken as the model gives it.
    if (has_tb(job)) record_served_urgent[job] = job_urgent[job] && !record[0][COMP0_NO_PREEMPT];
    else record_served_urgent[job] = job_served[job] != 0;
    if (must_serve_urgent[job] && !record_served_urgent[job]) begin
      errors++;
      $error("completion of job %0d is served without preemption, but a later job without URGENT completed ahead of it",
             job);
    end
    if (!record_served_urgent[job]) begin
      for (int i = 0; i < job; i++) begin
        if (record_taken[i]) continue;
        if (job_served[i] == 0) begin
          errors++;
          $error("completion of job %0d, served without URGENT, is read ahead of job %0d, which is also served without URGENT",
                 job, i);
        end else begin
          must_serve_urgent[i] = 1'b1;
        end
      end
    end
    record_taken[job] = 1'b1;
    record_preempted[job] = record[0][COMP0_PREEMPTED];
    record_sequence.push_back(job);

    // ERROR needs an error flag on this record or one not yet taken, and a
    // record that entered after the last clear must have set COMPLETION
    flagged = 1'b0;
    for (int j = 0; j < jobs && 4 * j < comp_words.size(); j++)
      if ((!record_taken[j] || j == job) && comp_words[4*j][23:16] != 0) flagged = 1'b1;
    if ((irq_status & IRQ_ERROR) && !flagged) begin
      errors++;
      $error("IRQ_STATUS.ERROR set before completion of job %0d, but no record left has an error flag",
             job);
    end
    if (fresh && !(irq_status & IRQ_COMPLETION)) begin
      errors++;
      $error("IRQ_STATUS.COMPLETION clear with the completion of job %0d in the FIFO", job);
    end
    if (fresh && comp_words[4*job][23:16] != 0 && !(irq_status & IRQ_ERROR)) begin
      errors++;
      $error("IRQ_STATUS.ERROR clear with the completion of job %0d in the FIFO, whose error flags are %h",
             job, comp_words[4*job][23:16]);
    end
    return job;
  endfunction

  // PREEMPTED only on a job with code blocks served without URGENT that has a
  // job served URGENT with code blocks within the 15 jobs behind it, or a
  // PREEMPTED job within the 15 ahead of it, whose parked blocks make it
  // park by the second rule. The statistics then follow from the records.
  task automatic urgent_finish(input bit quiesced);
    logic [31:0] preempt_count;
    logic [31:0] parked;
    logic [31:0] resumed;
    int preempted_jobs;
    int preempted_blocks;
    bit any_served;
    if (!urgent_run && !check_stats) return;
    axil_read(REG_STAT_PREEMPT, preempt_count);
    axil_read(REG_STAT_PARKED, parked);
    axil_read(REG_STAT_RESUMED, resumed);
    preempted_jobs = 0;
    preempted_blocks = 0;
    any_served = 1'b0;
    for (int j = 0; j < jobs; j++) begin
      bit behind;
      if (record_served_urgent[j] && has_tb(j)) any_served = 1'b1;
      if (!record_preempted[j]) continue;
      preempted_jobs++;
      preempted_blocks += int'(comp_words[4*j+1][7:0]);
      behind = 1'b0;
      for (int k = j + 1; k < jobs && k < j + 16; k++)
        if (record_served_urgent[k] && has_tb(k)) behind = 1'b1;
      for (int k = j > 15 ? j - 15 : 0; k < j; k++)
        if (record_preempted[k]) behind = 1'b1;
      if (record_served_urgent[j] || !has_tb(j) || !behind) begin
        errors++;
        $error("completion of job %0d carries PREEMPTED, but it is %s", j,
               record_served_urgent[j] ? "served as URGENT" :
               !has_tb(j) ? "a job without code blocks" :
               "neither followed by a job served as URGENT nor behind a preempted job");
      end
    end
    foreach (expect_preempted[i]) begin
      if (!record_preempted[expect_preempted[i]]) begin
        errors++;
        $error("job %0d was expected to be preempted, but its record has no PREEMPTED", expect_preempted[i]);
      end
    end
    $display("preemption: STAT_PREEMPT %0d, STAT_PARKED %0d, STAT_RESUMED %0d, %0d records with PREEMPTED over %0d code blocks",
             preempt_count, parked, resumed, preempted_jobs, preempted_blocks);
    if (preempt_count != preempted_jobs) begin
      errors++;
      $error("STAT_PREEMPT reads %0d, but %0d records carry PREEMPTED", preempt_count, preempted_jobs);
    end
    if (!quiesced && parked != resumed) begin
      errors++;
      $error("STAT_PARKED reads %0d and STAT_RESUMED %0d after a run without quiesce", parked, resumed);
    end
    if (parked < preempt_count || parked > preempted_blocks) begin
      errors++;
      $error("STAT_PARKED reads %0d, outside %0d to %0d, the preempted jobs and their code blocks",
             parked, preempt_count, preempted_blocks);
    end
    if (!any_served && parked != 0) begin
      errors++;
      $error("STAT_PARKED reads %0d in a run with no job served as URGENT", parked);
    end
    if (overlap_first >= 0) begin
      $display("HARQ reads of jobs %0d and %0d outstanding together in %0d cycles", overlap_first,
               overlap_second, overlap_cycles);
      if (overlap_cycles == 0) begin
        errors++;
        $error("test set-up: the HARQ reads of jobs %0d and %0d never met", overlap_first,
               overlap_second);
      end
    end
    urgent_latency();
  endtask

  // Level of irq in a cycle, from its changes
  function automatic bit irq_level_at(input longint at);
    bit level = 1'b0;
    foreach (irq_change_cycle[i]) if (irq_change_cycle[i] <= at) level = irq_change_level[i];
    return level;
  endfunction

  // The URGENT job's TB status beat within T_in + 2 T_blk + T_alone of its
  // posting, and its record within the HARQ write latency of that beat. A
  // run with +latency_miss=K must miss the bound by K T_blk instead.
  task automatic urgent_latency();
    int tag_alone;
    int tag_urgent;
    longint t_in;
    longint t_blk;
    longint t_alone;
    longint latency;
    longint bound;
    longint status_at;
    longint record_at;
    int iters;
    if (latency_urgent < 0) return;
    tag_alone = int'(desc_word(latency_alone, 0) & 32'hFFFF);
    tag_urgent = int'(desc_word(latency_urgent, 0) & 32'hFFFF);
    if (!u_tb.last_cycle.exists(tag_alone) || !u_tb.last_cycle.exists(tag_urgent) ||
        post_cycle[latency_alone] < 0 || post_cycle[latency_urgent] < 0) begin
      errors++;
      $error("the latency needs the TB packets and posts of jobs %0d and %0d", latency_alone,
             latency_urgent);
      return;
    end

    // The long job's blocks must all run to the limit
    iters = int'(comp_words[4*latency_long+1][7:0]) * int'(desc_word(latency_long, 2)[21:16]);
    if (comp_words[4*latency_long+2][15:0] != 16'(iters)) begin
      errors++;
      $error("test set-up: the long job's blocks run %0d iterations, not %0d at the limit",
             comp_words[4*latency_long+2][15:0], iters);
    end
    t_in = LLR_LANES == 16 ? job_t_in16[latency_long] : job_t_in8[latency_long];
    t_blk = job_t_blk[latency_long];
    t_alone = u_tb.last_cycle[tag_alone] - post_cycle[latency_alone];
    bound = t_in + 2 * t_blk + t_alone;
    status_at = u_tb.last_cycle[tag_urgent];
    latency = status_at - post_cycle[latency_urgent];
    $display("preemption latency: T_in %0d, T_blk %0d, T_alone %0d, bound %0d cycles", t_in, t_blk,
             t_alone, bound);
    $display("preemption latency: job %0d status beat %0d cycles after its post, margin %0d cycles (%.2f T_blk)",
             latency_urgent, latency, bound - latency, real'(bound - latency) / real'(t_blk));
    if (latency_miss >= 0) begin
      if (latency <= bound + latency_miss * t_blk) begin
        errors++;
        $error("without URGENT the status beat leaves %0d cycles after its post, which misses the bound by less than %0d T_blk",
               latency, latency_miss);
      end
      return;
    end
    if (latency > bound) begin
      errors++;
      $error("the URGENT job's status beat leaves %0d cycles after its post, above the bound of %0d",
             latency, bound);
    end

    // The record's entry into the FIFO is the next rise of irq, which holds
    // only while no other record waits
    if (record_sequence.size() <= post_first || record_sequence[post_first] != latency_urgent) begin
      errors++;
      $error("the first record after the post is not the URGENT job's, so its entry cannot be timed");
      return;
    end
    if (irq_level_at(status_at)) begin
      errors++;
      $error("irq is high at the URGENT job's status beat, so its record's entry cannot be timed");
      return;
    end
    record_at = -1;
    foreach (irq_change_cycle[i])
      if (record_at < 0 && irq_change_cycle[i] > status_at && irq_change_level[i])
        record_at = irq_change_cycle[i];
    $display("preemption latency: job %0d record %0d cycles after its status beat, limit %0d",
             latency_urgent, record_at - status_at, harq_latency_max);
    if (record_at < 0 || record_at - status_at > harq_latency_max) begin
      errors++;
      $error("the URGENT job's record enters the FIFO %0d cycles after its status beat, above the HARQ write latency of %0d",
             record_at - status_at, harq_latency_max);
    end
  endtask
