// Governor checks of tb_top: our own TIME, compare masks and the run log

  localparam REG_TIME = 12'h034;
  localparam REG_STAT_LATE = 12'h084;
  localparam REG_STAT_CAPPED = 12'h088;
  localparam REG_STAT_DL_STOP = 12'h08C;

  // TIME as a read accepted in this cycle would return it. A write takes
  // effect in the cycle after its AW and W have both been accepted, and
  // TIME shows the written value from the cycle after that.
  logic [31:0] gov_time = '0;
  bit gov_aw_done = 1'b0;
  bit gov_w_done = 1'b0;
  logic [11:0] gov_aw_addr;
  logic [31:0] gov_w_data;
  bit gov_effect = 1'b0;
  logic [31:0] gov_effect_value;
  bit gov_load = 1'b0;
  logic [31:0] gov_load_value;
  bit gov_was_reset = 1'b1;

  // TIME reads of the register, checked against our own count
  bit gov_read_pending = 1'b0;
  logic [31:0] gov_read_expect;
  int gov_time_reads = 0;

  int gov_fd = 0;
  string gov_log_path;

  // Vector options: a TIME write before the first job, and one between jobs
  bit gov_time_set = 1'b0;
  logic [31:0] gov_time_set_value;
  int gov_write_job = -1;
  logic [31:0] gov_write_value;
  bit gov_llr_held = 1'b0;

  // A TIME write while blocks decode, once this many TB beats are out
  int gov_jump_beats = 0;
  int gov_tb_beats = 0;
  logic [31:0] gov_jump = '0;
  bit gov_jumped = 1'b0;

  // Deadlines in desc.txt relative to our TIME when software posts the job
  bit gov_deadline_at_post = 1'b0;
  localparam GOV_DEADLINE_WORD = 15;

  // Record timing: HARQ write responses and rises of irq
  bit gov_irq_last = 1'b0;

  // Compare masks of the records, and counters left to the post-check
  logic [31:0] gov_comp_mask[$];
  bit gov_stat_free[string];

  always @(posedge clk) begin
    bit aw_now;
    bit w_now;
    aw_now = gov_aw_done;
    w_now = gov_w_done;
    if (!rst_n) begin
      gov_time <= '0;
      gov_aw_done <= 1'b0;
      gov_w_done <= 1'b0;
      gov_effect <= 1'b0;
      gov_load <= 1'b0;
      gov_read_pending <= 1'b0;
      gov_was_reset <= 1'b1;
    end else begin
      if (gov_was_reset && gov_fd != 0) $fdisplay(gov_fd, "reset %0d", cycle);
      gov_was_reset <= 1'b0;

      // Read check
      if (s_axil_arvalid && s_axil_arready && s_axil_araddr == REG_TIME) begin
        gov_read_pending <= 1'b1;
        gov_read_expect <= gov_time;
      end
      if (s_axil_rvalid && s_axil_rready && gov_read_pending) begin
        gov_read_pending <= 1'b0;
        gov_time_reads++;
        if (s_axil_rdata !== gov_read_expect) begin
          errors++;
          $error("cycle %0d: TIME reads %h, the testbench counts %h", cycle, s_axil_rdata,
                 gov_read_expect);
        end
      end

      // Write tracking
      if (s_axil_awvalid && s_axil_awready) begin
        aw_now = 1'b1;
        gov_aw_addr <= s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_now = 1'b1;
        gov_w_data <= s_axil_wdata;
      end
      if (aw_now && w_now) begin
        logic [11:0] addr;
        logic [31:0] data;
        addr = (s_axil_awvalid && s_axil_awready) ? s_axil_awaddr : gov_aw_addr;
        data = (s_axil_wvalid && s_axil_wready) ? s_axil_wdata : gov_w_data;
        gov_aw_done <= 1'b0;
        gov_w_done <= 1'b0;
        gov_effect <= (addr == REG_TIME);
        gov_effect_value <= data;
      end else begin
        gov_aw_done <= aw_now;
        gov_w_done <= w_now;
        gov_effect <= 1'b0;
      end

      // Count
      gov_load <= gov_effect;
      gov_load_value <= gov_effect_value;
      if (gov_effect) gov_time <= gov_effect_value;
      else gov_time <= gov_time + 32'd1;
      if (gov_load && gov_fd != 0) $fdisplay(gov_fd, "time %0d %h", cycle, gov_time);

      // Write responses and irq, which bound when a record enters the FIFO
      if (m_axi_harq_bvalid && m_axi_harq_bready && gov_fd != 0)
        $fdisplay(gov_fd, "hb %0d %h", cycle, m_axi_harq_bid);
      gov_irq_last <= irq;
      if (irq && !gov_irq_last && gov_fd != 0) $fdisplay(gov_fd, "irq %0d", cycle);

      // TB beats with the TIME of their transfer
      if (m_axis_tb_tvalid && m_axis_tb_tready) gov_tb_beats++;
      if (m_axis_tb_tvalid && m_axis_tb_tready && gov_fd != 0)
        $fdisplay(gov_fd, "tb %0d %h %h %b %h %h", cycle, gov_time, m_axis_tb_tuser, m_axis_tb_tlast,
                  m_axis_tb_tkeep, m_axis_tb_tdata);
    end
  end

  // Before a TIME write between jobs the LLR source stops after the last
  // beat of the job whose record comes first
  always @(negedge clk) begin
    if (gov_write_job >= 0 && !gov_llr_held && gov_write_job + 1 < u_llr.job_first_beat.size() &&
        s_axis_llr_tvalid && u_llr.index == u_llr.job_first_beat[gov_write_job+1] - 1) begin
      llr_enable = 1'b0;
      gov_llr_held = 1'b1;
    end
  end

  task automatic gov_read_options();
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
        "time_set": begin
          gov_time_set = 1'b1;
          gov_time_set_value = value[31:0];
        end
        "time_write_job": gov_write_job = int'(value);
        "time_write_value": gov_write_value = value[31:0];
        "deadline_at_post": gov_deadline_at_post = value != 0;
        default: ;
      endcase
    end
    $fclose(fd);
  endtask

  task automatic gov_load_vectors();
    int fd;
    logic [31:0] m[4];
    string name;
    gov_read_options();
    void'($value$plusargs("gov_jump_after_tb=%d", gov_jump_beats));
    void'($value$plusargs("gov_jump=%d", gov_jump));
    u_tb.load_mask(path("tb_mask.txt"));
    gov_comp_mask.delete();
    fd = $fopen(path("comp_mask.txt"), "r");
    if (fd != 0) begin
      while ($fscanf(fd, "%h %h %h %h", m[0], m[1], m[2], m[3]) == 4)
        for (int w = 0; w < 4; w++) gov_comp_mask.push_back(m[w]);
      $fclose(fd);
    end
    fd = $fopen(path("stats_free.txt"), "r");
    if (fd != 0) begin
      while ($fscanf(fd, "%s", name) == 1) gov_stat_free[name] = 1'b1;
      $fclose(fd);
    end
    if ($value$plusargs("gov_log=%s", gov_log_path)) begin
      gov_fd = $fopen(gov_log_path, "w");
      if (gov_fd == 0) $fatal(1, "cannot write %s", gov_log_path);
    end else if (gov_stat_free.size() > 0 || gov_comp_mask.size() > 0) begin
      errors++;
      $error("the vectors leave governed outputs to the post-check, which needs +gov_log");
    end
  endtask

  function automatic logic [31:0] gov_record_mask(input int record, input int word);
    if (4 * record + word < gov_comp_mask.size()) return gov_comp_mask[4*record+word];
    return '1;
  endfunction

  // A record that the model gave in full, or with its governed fields left
  // to the post-check; word 3 unchecked with +no_ring_index
  function automatic bit gov_record_matches(input int record, input logic [31:0] word[4],
                                            input bit skip_word3);
    for (int w = 0; w < 4; w++)
      if (!(w == 3 && skip_word3) &&
          (word[w] & gov_record_mask(record, w)) !== (expected_record(record, w) & gov_record_mask(record, w)))
        return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit gov_free_counter(input string name);
    return gov_stat_free.exists(name);
  endfunction

  task automatic gov_log_record(input logic [31:0] w0, input logic [31:0] w1, input logic [31:0] w2,
                                input logic [31:0] w3);
    if (gov_fd != 0) $fdisplay(gov_fd, "rec %h %h %h %h %0d", w0, w1, w2, w3, cycle);
  endtask

  // Software that posts a job sets its DEADLINE from TIME, here our own
  // count, plus the value in desc.txt. Jobs posted before the reset ends are
  // posted again from gov_configure.
  task automatic gov_post(input int job, input longint slot_base);
    logic [31:0] deadline;
    if (!gov_deadline_at_post) return;
    deadline = desc_word(job, GOV_DEADLINE_WORD) + gov_time;
    u_desc_mem.poke(`PUD_ADDR_W'(slot_base + 4 * (GOV_DEADLINE_WORD - 1)),
                    {deadline, desc_word(job, GOV_DEADLINE_WORD - 1)});
    if (gov_fd != 0) $fdisplay(gov_fd, "post %0d %0d %h", job, cycle, deadline);
  endtask

  task automatic gov_write_time(input logic [31:0] value);
    logic [31:0] data;
    axil_write(REG_TIME, value);
    axil_read(REG_TIME, data);
  endtask

  // In configure, ahead of CTRL.ENABLE
  task automatic gov_configure();
    logic [31:0] data;
    if (gov_fd != 0) axil_read(REG_TIME, data);
    if (gov_time_set) gov_write_time(gov_time_set_value);
    if (gov_deadline_at_post && ring_slots == 0) begin
      errors++;
      $error("deadlines set at posting need +ring_slots");
    end
    for (int j = 0; j < posted; j++) gov_post(j, ring_base + 512 * (j % ring_slots));
    gov_llr_held = 1'b0;
  endtask

  // From the record loop
  task automatic gov_poll();
    if (gov_jump_beats == 0 || gov_jumped || gov_tb_beats < gov_jump_beats) return;
    gov_jumped = 1'b1;
    gov_write_time(gov_time + gov_jump);
    $display("cycle %0d: TIME moved on by %0d", cycle, $signed(gov_jump));
  endtask

  // After record `taken` has been popped
  task automatic gov_after_pop(input int taken);
    if (taken != gov_write_job) return;
    if (!gov_llr_held) begin
      errors++;
      $error("the LLR source did not stop after job %0d for the TIME write", taken);
    end
    gov_write_time(gov_write_value);
    llr_enable = 1'b1;
  endtask

  task automatic gov_log_counter(input string name, input logic [11:0] addr);
    logic [31:0] data;
    axil_read(addr, data);
    $fdisplay(gov_fd, "stat %s %0d", name, data);
  endtask

  // Ahead of the closing report
  task automatic gov_finish();
    if (gov_fd == 0) return;
    for (int j = 0; j < u_llr.job_first_beat.size(); j++)
      if (u_llr.job_first_beat[j] < u_llr.transfer_cycle.size())
        $fdisplay(gov_fd, "llr %0d %0d", j, u_llr.transfer_cycle[u_llr.job_first_beat[j]]);
    gov_log_counter("jobs", REG_STAT_JOBS);
    gov_log_counter("blocks", REG_STAT_BLOCKS);
    gov_log_counter("crc_fail", REG_STAT_CRC_FAIL);
    gov_log_counter("iters", REG_STAT_ITERS);
    gov_log_counter("early_stop", REG_STAT_EARLY_STOP);
    gov_log_counter("late", REG_STAT_LATE);
    gov_log_counter("capped", REG_STAT_CAPPED);
    gov_log_counter("dl_stop", REG_STAT_DL_STOP);
    $fdisplay(gov_fd, "end %0d reads %0d", cycle, gov_time_reads);
    if (gov_jump_beats > 0 && !gov_jumped) begin
      errors++;
      $error("the TIME write after %0d TB beats never happened", gov_jump_beats);
    end
    $fclose(gov_fd);
    gov_fd = 0;
    if (gov_time_reads == 0) begin
      errors++;
      $error("TIME was never read back");
    end
  endtask
