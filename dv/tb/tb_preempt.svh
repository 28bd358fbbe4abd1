// Preemption checks of tb_top: the park ring at the HARQ port, injected park
// and resume errors, record order and the counters of a run that parks

  localparam PREEMPT_REG_PARK_BASE_LO = 12'h094;
  localparam PREEMPT_REG_PARK_BASE_HI = 12'h098;
  localparam PREEMPT_REG_PARK_BLOCKS = 12'h09C;
  localparam PREEMPT_REG_STAT_PREEMPT = 12'h0A0;
  localparam PREEMPT_REG_STAT_PARKED = 12'h0A4;
  localparam PREEMPT_REG_STAT_RESUMED = 12'h0A8;
  localparam PREEMPT_REG_COMP_DATA3 = 12'h04C;
  localparam PREEMPT_SLOT_BYTES = 25600;
  localparam PREEMPT_SLOTS = 256;
  localparam PREEMPT_LINE_BYTES = `PUD_LINE_W / 8;
  localparam PREEMPT_BURST_BYTES = PREEMPT_LINE_BYTES * `PUD_HARQ_BURST;
  localparam PREEMPT_CB_BYTES = 25600;
  localparam PREEMPT_CB_BYTES_H4 = 12800;
  localparam PREEMPT_DESC_HARQ4_BIT = 21;
  localparam PREEMPT_DESC_COMBINE_BIT = 18;
  localparam PREEMPT_HARQ_AXI = 32'h1 << (16 + `PUD_ERR_HARQ_AXI);

  // Park ring registers as the block takes the writes
  logic [`PUD_ADDR_W-1:0] preempt_park_base = '0;
  int preempt_park_blocks = 0;
  bit preempt_aw_seen = 1'b0;
  bit preempt_w_seen = 1'b0;
  logic [11:0] preempt_aw_addr;
  logic [31:0] preempt_w_data;

  // Park ring occupancy. A slot is opened by the write of its line 0 and
  // freed once every line written to it has come back on R.
  int preempt_slot_written[PREEMPT_SLOTS];
  int preempt_slot_read[PREEMPT_SLOTS];
  int preempt_slot_bursts[PREEMPT_SLOTS];
  int preempt_slot_answered[PREEMPT_SLOTS];
  bit preempt_slot_busy[PREEMPT_SLOTS];
  bit preempt_slot_reading[PREEMPT_SLOTS];
  int preempt_next_slot = 0;
  int preempt_open_slot = -1;
  int preempt_slots_busy = 0;
  int preempt_slots_peak = 0;
  int preempt_parks_seen = 0;  // since the last reset, as the counters
  bit preempt_ring_full = 1'b0;
  bit preempt_ring_wrapped = 1'b0;
  int preempt_write_slot[$];
  int preempt_read_slot[2**`PUD_HARQ_ID_W];

  // Options
  bit preempt_reset_on_park = 1'b0;
  bit preempt_reset_on_urgent_tb = 1'b0;
  int preempt_min_parked = 0;
  int preempt_max_parked = -1;
  int preempt_min_park_slots = 0;
  bit preempt_expect_full = 1'b0;
  int preempt_abort_job = -1;
  int preempt_ahead_job = -1;
  int preempt_behind_job = -1;

  // Injected errors that the model's axi_err.txt does not name, and what they
  // add to STAT_AXI_ERR
  typedef struct {
    bit write;
    bit park;
    int job;
    int slot;
    int index;
    logic [1:0] resp;
    logic [`PUD_ADDR_W-1:0] addr;
    int count;
  } preempt_fault_t;
  preempt_fault_t preempt_faults[$];
  bit preempt_faults_armed = 1'b0;
  int preempt_axi_extra = 0;

  // Records as software reads them: word 0, then word 3 with the ring index
  logic [31:0] preempt_word0;
  logic [11:0] preempt_read_addr;
  int preempt_resets = 0;
  int preempt_record_index[$];
  logic [31:0] preempt_record_word0[$];
  int preempt_record_phase[$];

  function automatic bit preempt_in_ring(input logic [`PUD_ADDR_W-1:0] addr);
    return preempt_park_blocks > 0 && addr >= preempt_park_base &&
        addr < preempt_park_base + `PUD_ADDR_W'(PREEMPT_SLOT_BYTES * preempt_park_blocks);
  endfunction

  function automatic void preempt_clear_ring();
    foreach (preempt_slot_busy[s]) begin
      preempt_slot_written[s] = 0;
      preempt_slot_read[s] = 0;
      preempt_slot_bursts[s] = 0;
      preempt_slot_answered[s] = 0;
      preempt_slot_busy[s] = 1'b0;
      preempt_slot_reading[s] = 1'b0;
    end
    foreach (preempt_read_slot[i]) preempt_read_slot[i] = -1;
    preempt_write_slot.delete();
    preempt_next_slot = 0;
    preempt_open_slot = -1;
    preempt_slots_busy = 0;
  endfunction

  // A park write: line 0 opens the next slot in rotation, which must have
  // been read back whole, and the rest of the block follows in that slot
  function automatic void preempt_park_write(input logic [`PUD_ADDR_W-1:0] addr, input int beats);
    longint offset;
    int slot;
    offset = longint'(addr - preempt_park_base);
    slot = int'(offset / PREEMPT_SLOT_BYTES);
    offset = offset % PREEMPT_SLOT_BYTES;
    if (offset % PREEMPT_BURST_BYTES != 0 || offset + beats * PREEMPT_LINE_BYTES > PREEMPT_SLOT_BYTES) begin
      protocol_errors++;
      $error("cycle %0d: park write at %h of %0d lines leaves its burst or slot", cycle, addr, beats);
    end
    if (offset == 0) begin
      if (slot != preempt_next_slot) begin
        protocol_errors++;
        $error("cycle %0d: park slot %0d opened, the rotation is at slot %0d", cycle, slot,
               preempt_next_slot);
      end
      if (preempt_slot_busy[slot]) begin
        protocol_errors++;
        $error("cycle %0d: park slot %0d written again with %0d of its %0d lines not read back",
               cycle, slot, preempt_slot_written[slot] - preempt_slot_read[slot],
               preempt_slot_written[slot]);
      end else begin
        preempt_slots_busy++;
      end
      if (slot == preempt_park_blocks - 1) preempt_ring_wrapped = 1'b1;
      preempt_slot_busy[slot] = 1'b1;
      preempt_slot_reading[slot] = 1'b0;
      preempt_slot_written[slot] = 0;
      preempt_slot_read[slot] = 0;
      preempt_slot_bursts[slot] = 0;
      preempt_slot_answered[slot] = 0;
      preempt_next_slot = (slot + 1) % preempt_park_blocks;
      preempt_open_slot = slot;
      preempt_parks_seen++;
      if (preempt_slots_busy > preempt_slots_peak) preempt_slots_peak = preempt_slots_busy;
      if (preempt_slots_busy == preempt_park_blocks) preempt_ring_full = 1'b1;
      if (preempt_reset_on_park && !reset_done)
        reset_beats = u_llr.transfer_cycle.size() > 0 ? u_llr.transfer_cycle.size() : 1;
    end else if (slot != preempt_open_slot || preempt_slot_reading[slot]) begin
      protocol_errors++;
      $error("cycle %0d: park write at %h in slot %0d, which is not the slot being written", cycle,
             addr, slot);
    end
    preempt_slot_written[slot] += beats;
    preempt_slot_bursts[slot]++;
    preempt_write_slot.push_back(slot);
  endfunction

  // A resume read of the park ring starts once every park write of its slot
  // has been answered
  function automatic void preempt_park_read(input logic [`PUD_ADDR_W-1:0] addr,
                                            input logic [`PUD_HARQ_ID_W-1:0] id);
    int slot;
    slot = int'(longint'(addr - preempt_park_base) / PREEMPT_SLOT_BYTES);
    if (!preempt_slot_busy[slot]) begin
      protocol_errors++;
      $error("cycle %0d: read of park slot %0d at %h, which holds no parked block", cycle, slot, addr);
    end else if (preempt_slot_answered[slot] != preempt_slot_bursts[slot]) begin
      protocol_errors++;
      $error("cycle %0d: read of park slot %0d with %0d of its writes unanswered", cycle, slot,
             preempt_slot_bursts[slot] - preempt_slot_answered[slot]);
    end
    preempt_slot_reading[slot] = 1'b1;
    preempt_read_slot[id] = slot;
    if (preempt_open_slot == slot) preempt_open_slot = -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      preempt_park_base <= '0;
      preempt_park_blocks <= 0;
      preempt_aw_seen <= 1'b0;
      preempt_w_seen <= 1'b0;
      preempt_parks_seen <= 0;
      preempt_clear_ring();
    end else begin
      bit aw_now;
      bit w_now;

      // Register writes
      aw_now = preempt_aw_seen;
      w_now = preempt_w_seen;
      if (s_axil_awvalid && s_axil_awready) begin
        aw_now = 1'b1;
        preempt_aw_addr = s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_now = 1'b1;
        preempt_w_data = s_axil_wdata;
      end
      if (aw_now && w_now) begin
        case (preempt_aw_addr)
          PREEMPT_REG_PARK_BASE_LO: preempt_park_base[31:9] <= preempt_w_data[31:9];
          PREEMPT_REG_PARK_BASE_HI: preempt_park_base[39:32] <= preempt_w_data[7:0];
          PREEMPT_REG_PARK_BLOCKS: preempt_park_blocks <= int'(preempt_w_data[7:0]);
          default: ;
        endcase
        aw_now = 1'b0;
        w_now = 1'b0;
      end
      preempt_aw_seen <= aw_now;
      preempt_w_seen <= w_now;

      // Records
      if (s_axil_arvalid && s_axil_arready) preempt_read_addr <= s_axil_araddr;
      if (s_axil_rvalid && s_axil_rready) begin
        logic [11:0] addr;
        addr = (s_axil_arvalid && s_axil_arready) ? s_axil_araddr : preempt_read_addr;
        if (addr == REG_COMP_DATA0) preempt_word0 = s_axil_rdata;
        if (addr == PREEMPT_REG_COMP_DATA3) begin
          preempt_record_index.push_back(int'(s_axil_rdata[15:0]));
          preempt_record_word0.push_back(preempt_word0);
          preempt_record_phase.push_back(preempt_resets);
        end
      end

      // The first TB beat of an URGENT job, while an older packet waits
      if (preempt_reset_on_urgent_tb && !reset_done && m_axis_tb_tvalid && m_axis_tb_tready &&
          m_axis_tb_tid)
        reset_beats = u_llr.transfer_cycle.size() > 0 ? u_llr.transfer_cycle.size() : 1;

      // Park ring traffic
      if (m_axi_harq_awvalid && m_axi_harq_awready) begin
        if (preempt_in_ring(m_axi_harq_awaddr))
          preempt_park_write(m_axi_harq_awaddr, int'(m_axi_harq_awlen) + 1);
        else
          preempt_write_slot.push_back(-1);
      end
      if (m_axi_harq_bvalid && m_axi_harq_bready && preempt_write_slot.size() > 0) begin
        int slot;
        slot = preempt_write_slot.pop_front();
        if (slot >= 0) preempt_slot_answered[slot]++;
      end
      if (m_axi_harq_arvalid && m_axi_harq_arready) begin
        if (preempt_in_ring(m_axi_harq_araddr)) preempt_park_read(m_axi_harq_araddr, m_axi_harq_arid);
        else preempt_read_slot[m_axi_harq_arid] = -1;
      end
      if (m_axi_harq_rvalid && m_axi_harq_rready && preempt_read_slot[m_axi_harq_rid] >= 0) begin
        int slot;
        slot = preempt_read_slot[m_axi_harq_rid];
        preempt_slot_read[slot]++;
        if (preempt_slot_busy[slot] && preempt_slot_read[slot] == preempt_slot_written[slot]) begin
          preempt_slot_busy[slot] = 1'b0;
          preempt_slots_busy--;
        end
        if (m_axi_harq_rlast) preempt_read_slot[m_axi_harq_rid] = -1;
      end
    end
  end

  bit preempt_was_out = 1'b0;
  always @(posedge clk) begin
    if (preempt_was_out && !rst_n) preempt_resets++;
    preempt_was_out <= rst_n;
  end

  // Plusargs of the form N:N:N[:decerr]
  function automatic void preempt_parse_fault(input string name, input string text,
                                              ref int fields[$], ref logic [1:0] resp);
    longint values[$];
    string numbers;
    resp = `PUD_AXI_RESP_SLVERR;
    numbers = text;
    if (text.len() > 7 && text.substr(text.len() - 7, text.len() - 1) == ":decerr") begin
      resp = 2'b11;
      numbers = text.substr(0, text.len() - 8);
    end
    for (int i = 0; i < numbers.len(); i++) if (numbers.getc(i) == ":") numbers.putc(i, ",");
    parse_list(name, numbers, values);
    fields.delete();
    foreach (values[i]) fields.push_back(int'(values[i]));
  endfunction

  function automatic logic [`PUD_ADDR_W-1:0] preempt_region(input int job, input int block);
    logic [`PUD_ADDR_W-1:0] base;
    logic [`PUD_ADDR_W-1:0] stride;
    base = {desc_word(job, 4)[7:0], desc_word(job, 3)[31:9], 9'h0};
    stride = `PUD_ADDR_W'({desc_word(job, 5)[31:9], 9'h0});
    return base + `PUD_ADDR_W'(desc_word(job, 2)[31:28]) * stride +
        `PUD_ADDR_W'(block * (desc_word(job, 0)[PREEMPT_DESC_HARQ4_BIT] ? PREEMPT_CB_BYTES_H4 : PREEMPT_CB_BYTES));
  endfunction

  function automatic bit preempt_after_line(input logic [`PUD_ADDR_W-1:0] addr,
                                            output logic [`PUD_LINE_W-1:0] data);
    foreach (harq_after_addr[i])
      if (harq_after_addr[i] == addr) begin
        data = harq_after_data[i];
        return 1'b1;
      end
    return 1'b0;
  endfunction

  // An injected read error gives the line as zeros. The model knows nothing
  // of these errors, so each one must fall on a line whose value is 0 in
  // every block it can hit, and then the decoder input stays the model's and
  // only the job's HARQ_AXI flag and STAT_AXI_ERR change.
  function automatic void preempt_add_fault(input string name, input bit write, input bit park);
    string text;
    int fields[$];
    logic [1:0] resp;
    preempt_fault_t fault;
    logic [`PUD_LINE_W-1:0] data;
    if (!$value$plusargs({name, "=%s"}, text)) return;
    preempt_parse_fault(name, text, fields, resp);
    if (fields.size() != 3) $fatal(1, "+%s=%s needs JOB:%s:%s", name, text,
                                   park ? "SLOT" : "BLOCK", write ? "BURST" : "LINE");
    fault.write = write;
    fault.park = park;
    fault.job = fields[0];
    fault.slot = fields[1];
    fault.index = fields[2];
    fault.resp = resp;
    if (fault.job >= jobs) $fatal(1, "+%s=%s: the run has %0d jobs", name, text, jobs);
    if (write && resp != `PUD_AXI_RESP_SLVERR)
      $fatal(1, "+%s: a DECERR write leaves the park slot undefined, so only SLVERR is checked", name);
    if (!park) begin
      // A resume read of the block's region: the job's own combine read, if
      // any, comes first, and no other job of the run may share the region
      if (desc_word(fault.job, 0)[PREEMPT_DESC_HARQ4_BIT])
        $fatal(1, "+%s: a HARQ4 block resumes from the park ring", name);
      fault.addr = preempt_region(fault.job, fault.slot) + `PUD_ADDR_W'(PREEMPT_LINE_BYTES * fault.index);
      fault.count = desc_word(fault.job, 0)[PREEMPT_DESC_COMBINE_BIT] ? 2 : 1;
      for (int j = 0; j < jobs; j++)
        if (j != fault.job && preempt_region(j, 0) == preempt_region(fault.job, 0))
          $fatal(1, "+%s: job %0d shares the region of job %0d", name, j, fault.job);
      if (!preempt_after_line(fault.addr, data) || data != '0)
        $fatal(1, "+%s: line %h is not 0 after the run, so zeros would change the decoder input",
               name, fault.addr);
    end else if (!write) begin
      // Any block of the job may take the slot, so the line must be 0 in
      // every block: half a memory line of the job's 4-bit region
      if (!desc_word(fault.job, 0)[PREEMPT_DESC_HARQ4_BIT])
        $fatal(1, "+%s: only HARQ4 blocks use the park ring", name);
      fault.count = 1;
      for (int r = 0; r < 256; r++) begin
        logic [`PUD_ADDR_W-1:0] line;
        line = preempt_region(fault.job, r) + `PUD_ADDR_W'(PREEMPT_LINE_BYTES * (fault.index / 2));
        if (!preempt_after_line(line, data)) begin
          if (r == 0) $fatal(1, "+%s: job %0d has no HARQ lines", name, fault.job);
          break;
        end
        if (data[128*(fault.index%2)+:128] != '0)
          $fatal(1, "+%s: values %0d to %0d of block %0d are not 0, so zeros would change the decoder input",
                 name, 32 * fault.index, 32 * fault.index + 31, r);
      end
    end else begin
      fault.count = 1;
    end
    comp_words[4*fault.job] |= PREEMPT_HARQ_AXI;
    preempt_axi_extra++;
    if (!park) u_harq_mem.fail_read(fault.addr, fault.count, fault.resp);
    preempt_faults.push_back(fault);
  endfunction

  // Park addresses are known once the testbench has written PARK_BASE and
  // PARK_BLOCKS, which it does ahead of the first job
  always @(posedge clk) begin
    if (rst_n && !preempt_faults_armed && preempt_park_blocks > 0) begin
      preempt_faults_armed = 1'b1;
      foreach (preempt_faults[i]) begin
        if (!preempt_faults[i].park) continue;
        preempt_faults[i].addr = preempt_park_base +
              `PUD_ADDR_W'(PREEMPT_SLOT_BYTES * preempt_faults[i].slot) +
              `PUD_ADDR_W'((preempt_faults[i].write ? PREEMPT_BURST_BYTES : PREEMPT_LINE_BYTES) *
                           preempt_faults[i].index);
        if (preempt_faults[i].write)
          u_harq_mem.fail_write(preempt_faults[i].addr, preempt_faults[i].count, preempt_faults[i].resp);
        else
          u_harq_mem.fail_read(preempt_faults[i].addr, preempt_faults[i].count, preempt_faults[i].resp);
      end
    end
  end

  function automatic void preempt_parse_pair(input string name, ref int first, ref int second);
    string text;
    longint values[$];
    if (!$value$plusargs({name, "=%s"}, text)) return;
    for (int i = 0; i < text.len(); i++) if (text.getc(i) == ":") text.putc(i, ",");
    parse_list(name, text, values);
    if (values.size() != 2) $fatal(1, "+%s needs two jobs", name);
    first = int'(values[0]);
    second = int'(values[1]);
  endfunction

  // After tb_top's initial block has read the vectors
  initial begin
    int job;
    @(posedge clk);
    preempt_clear_ring();
    preempt_reset_on_park = $test$plusargs("reset_on_park");
    preempt_reset_on_urgent_tb = $test$plusargs("reset_on_urgent_tb");
    if (preempt_reset_on_park || preempt_reset_on_urgent_tb) reset_beats = 32'h7FFF_FFFF;
    if ($value$plusargs("reset_at_job=%d", job)) begin
      if (job <= 0 || job >= u_llr.job_first_beat.size())
        $fatal(1, "+reset_at_job=%0d: the run has %0d jobs", job, u_llr.job_first_beat.size());
      reset_beats = u_llr.job_first_beat[job] + 1;
    end
    void'($value$plusargs("min_parked=%d", preempt_min_parked));
    void'($value$plusargs("max_parked=%d", preempt_max_parked));
    void'($value$plusargs("min_park_slots=%d", preempt_min_park_slots));
    preempt_expect_full = $test$plusargs("expect_park_full");
    void'($value$plusargs("expect_abort_job=%d", preempt_abort_job));
    preempt_parse_pair("record_ahead", preempt_ahead_job, preempt_behind_job);
    preempt_add_fault("resume_read_error", 1'b0, 1'b0);
    preempt_add_fault("park_read_error", 1'b0, 1'b1);
    preempt_add_fault("park_write_error", 1'b1, 1'b1);
  end

  function automatic int preempt_record_at(input int job, input int phase);
    foreach (preempt_record_index[i])
      if (preempt_record_phase[i] == phase && preempt_record_index[i] == ring_slot(job)) return i;
    return -1;
  endfunction

  task automatic preempt_counter(input string name, input logic [11:0] addr, output int value);
    logic [31:0] data;
    axil_read(addr, data);
    value = int'(data);
    $display("preemption: %s %0d", name, value);
  endtask

  // Ahead of the closing report
  task automatic preempt_finish();
    int preempted;
    int parked;
    int resumed;
    preempt_counter("STAT_PREEMPT", PREEMPT_REG_STAT_PREEMPT, preempted);
    preempt_counter("STAT_PARKED", PREEMPT_REG_STAT_PARKED, parked);
    preempt_counter("STAT_RESUMED", PREEMPT_REG_STAT_RESUMED, resumed);
    $display("preemption: park ring of %0d slots took %0d blocks, at most %0d slots in use%s",
             preempt_park_blocks, preempt_parks_seen, preempt_slots_peak,
             preempt_ring_full ? ", full" : "");
    if (parked < preempt_min_parked) begin
      errors++;
      $error("STAT_PARKED reads %0d, the run must park at least %0d blocks", parked, preempt_min_parked);
    end
    if (preempt_max_parked >= 0 && parked > preempt_max_parked) begin
      errors++;
      $error("STAT_PARKED reads %0d, the run may park at most %0d blocks", parked, preempt_max_parked);
    end
    if (preempt_parks_seen > parked) begin
      errors++;
      $error("%0d blocks were written to the park ring, but STAT_PARKED reads %0d", preempt_parks_seen,
             parked);
    end
    if (preempt_parks_seen < preempt_min_park_slots) begin
      errors++;
      $error("%0d blocks were written to the park ring, the run must write at least %0d",
             preempt_parks_seen, preempt_min_park_slots);
    end
    if (preempt_expect_full && !preempt_ring_full) begin
      errors++;
      $error("the park ring never held %0d blocks at once", preempt_park_blocks);
    end
    if (preempt_slots_busy != 0) begin
      errors++;
      $error("%0d park slots were never read back", preempt_slots_busy);
    end
    foreach (preempt_faults[i]) begin
      int seen;
      seen = preempt_faults[i].write ? u_harq_mem.writes_of(preempt_faults[i].addr) :
          u_harq_mem.reads_of(preempt_faults[i].addr);
      if (seen < preempt_faults[i].count) begin
        errors++;
        $error("HARQ %s at %h happened %0d times, so its error response %0d never came",
               preempt_faults[i].write ? "write" : "read", preempt_faults[i].addr, seen,
               preempt_faults[i].count);
      end
    end
    if (preempt_abort_job >= 0) begin
      int at;
      at = preempt_record_at(preempt_abort_job, 0);
      if (at < 0 || !(preempt_record_word0[at] & COMP_ABORT)) begin
        errors++;
        $error("job %0d had parked blocks at the quiesce, but its record %s", preempt_abort_job,
               at < 0 ? "was not read before the reset" : "has no ABORT");
      end
    end
    if (preempt_ahead_job >= 0) begin
      int ahead;
      int behind;
      ahead = preempt_record_at(preempt_ahead_job, preempt_resets);
      behind = preempt_record_at(preempt_behind_job, preempt_resets);
      if (ahead < 0 || behind < 0 || ahead > behind) begin
        errors++;
        $error("the record of job %0d must come ahead of the record of job %0d", preempt_ahead_job,
               preempt_behind_job);
      end
    end
  endtask

  // One line each, since coverage counts a cover point per source line
  c_park_ring_full : cover property (@(posedge clk) preempt_ring_full);
  c_park_ring_wrap : cover property (@(posedge clk) preempt_ring_wrapped);
