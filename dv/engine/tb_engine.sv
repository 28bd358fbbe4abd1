// Engine testbench: drives vector blocks and compares the decoded stream
`include "pud_defs.vh"

module tb_engine;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  string vec_path;
  string results_path;
  int seed;
  int stall_pct;
  int soft_stall_pct;
  bit expect_soft;

  reg quiesce = 1'b0;
  reg s_cmd_valid = 1'b0;
  wire s_cmd_ready;
  reg [`PUD_ECMD_W-1:0] s_cmd_data = '0;
  reg s_ld_valid = 1'b0;
  wire s_ld_ready;
  reg [255:0] s_ld_data = '0;
  reg s_ld_last = 1'b0;
  wire m_dec_valid;
  reg m_dec_ready = 1'b0;
  wire [63:0] m_dec_data;
  wire m_dec_last;
  wire [`PUD_DHDR_W-1:0] m_dec_hdr;
  wire m_soft_valid;
  reg m_soft_ready = 1'b0;
  wire [`PUD_LINE_W-1:0] m_soft_data;
  wire m_soft_last;
  wire [`PUD_SHDR_W-1:0] m_soft_hdr;
  wire idle;
  wire stat_valid;
  wire [`PUD_ITER_W-1:0] stat_iters;
  wire [15:0] stat_cycles;
  reg [`PUD_TIME_W-1:0] time_now = '0;
  wire [`PUD_ETA_W-1:0] start_eta;

  pud_ldpc_engine dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_cmd_valid(s_cmd_valid),
      .s_cmd_ready(s_cmd_ready),
      .s_cmd_data (s_cmd_data),
      .s_ld_valid (s_ld_valid),
      .s_ld_ready (s_ld_ready),
      .s_ld_data  (s_ld_data),
      .s_ld_last  (s_ld_last),
      .m_dec_valid(m_dec_valid),
      .m_dec_ready(m_dec_ready),
      .m_dec_data (m_dec_data),
      .m_dec_last (m_dec_last),
      .m_dec_hdr  (m_dec_hdr),
      .m_soft_valid(m_soft_valid),
      .m_soft_ready(m_soft_ready),
      .m_soft_data(m_soft_data),
      .m_soft_last(m_soft_last),
      .m_soft_hdr (m_soft_hdr),
      .quiesce    (quiesce),
      .idle       (idle),
      .stat_valid (stat_valid),
      .stat_iters (stat_iters),
      .stat_cycles(stat_cycles),
      .time_now   (time_now),
      .start_eta  (start_eta)
  );

  // Our own TIME
  // It counts from +time_start, and jumps ahead by +jump cycles once
  // +jump_delay cycles have passed since block +jump_block was sent. Every
  // value and jump goes into the results file, and the TIME of every cycle is
  // kept to find the cycle of each block's time stamp.
  int cycle = 0;
  int results_fd = 0;
  logic [31:0] time_start = '0;
  logic [31:0] jump_amount = '0;
  int jump_block = -1;
  int jump_delay = 0;
  int jump_cycle = -1;
  logic [31:0] time_hist[$];

  always @(posedge clk) begin
    time_hist.push_back(time_now);
    cycle <= cycle + 1;
    if (cycle == jump_cycle) begin
      time_now <= time_now + 32'd1 + jump_amount;
      if (results_fd != 0) $fdisplay(results_fd, "J %0d %0h", cycle + 1, time_now + 32'd1 + jump_amount);
    end else begin
      time_now <= time_now + 32'd1;
    end
  end

  // Vectors
  typedef struct {
    logic [`PUD_ECMD_W-1:0] cmd;
    logic [`PUD_DHDR_W-1:0] hdr;
    int first_line;
    int lines;
    int first_beat;
    int beats;
    int t_dec;
    int governed;
    int first_iter_beat;
    int send_cycle;
    int soft_groups;
    int first_soft;
    int iters;
  } block_t;

  block_t blocks[$];
  logic [255:0] lines[$];
  logic [63:0] beats[$];
  logic [255:0] soft_lines[$];
  int errors = 0;

  task automatic read_vectors();
    int fd;
    string tag;
    logic [`PUD_ECMD_W-1:0] cmd;
    logic [`PUD_DHDR_W-1:0] hdr;
    logic [255:0] line;
    logic [63:0] beat;
    int nlines;
    int nbeats;
    block_t b;
    fd = $fopen(vec_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", vec_path);
    while (!$feof(fd)) begin
      void'($fscanf(fd, "%s", tag));
      if (tag == "B") begin
        void'($fscanf(fd, "%h %d %d %h %d %d %d", cmd, nlines, nbeats, hdr, b.t_dec, b.governed,
                      b.soft_groups));
        b.cmd = cmd;
        b.hdr = hdr;
        b.lines = nlines;
        b.beats = nbeats;
        b.send_cycle = -1;
        b.first_line = lines.size();
        b.first_beat = beats.size();
        for (int i = 0; i < nlines; i++) begin
          void'($fscanf(fd, "%s %h", tag, line));
          lines.push_back(line);
        end
        for (int i = 0; i < nbeats; i++) begin
          void'($fscanf(fd, "%s %h", tag, beat));
          beats.push_back(beat);
        end
        // snapshots of every iteration of a governed block
        b.first_iter_beat = beats.size();
        for (int i = 0; i < b.governed * nbeats; i++) begin
          void'($fscanf(fd, "%s %h", tag, beat));
          beats.push_back(beat);
        end
        b.first_soft = soft_lines.size();
        for (int i = 0; i < b.soft_groups * nlines; i++) begin
          void'($fscanf(fd, "%s %h", tag, line));
          soft_lines.push_back(line);
        end
        b.iters = 0;
        blocks.push_back(b);
      end else if (tag == "E") begin
        break;
      end
    end
    $fclose(fd);
  endtask

  // Drivers
  task automatic send_blocks();
    foreach (blocks[n]) begin
      // a governed block's DEADLINE is an offset from our TIME at its send
      if (blocks[n].governed != 0) begin
        blocks[n].cmd[`PUD_ECMD_DEADLINE] = blocks[n].cmd[`PUD_ECMD_DEADLINE] + time_now;
        blocks[n].hdr[`PUD_DHDR_DEADLINE] = blocks[n].cmd[`PUD_ECMD_DEADLINE];
      end
      blocks[n].send_cycle = cycle;
      if (n == jump_block) jump_cycle = cycle + jump_delay;
      s_cmd_valid <= 1'b1;
      s_cmd_data  <= blocks[n].cmd;
      @(posedge clk);
      while (!s_cmd_ready) @(posedge clk);
      s_cmd_valid <= 1'b0;
      for (int i = 0; i < blocks[n].lines; i++) begin
        while ($urandom_range(99) < stall_pct) begin
          s_ld_valid <= 1'b0;
          @(posedge clk);
        end
        s_ld_valid <= 1'b1;
        s_ld_data  <= lines[blocks[n].first_line+i];
        s_ld_last  <= (i == blocks[n].lines - 1);
        @(posedge clk);
        while (!s_ld_ready) @(posedge clk);
      end
      s_ld_valid <= 1'b0;
      s_ld_last  <= 1'b0;
    end
  endtask

  always @(posedge clk) m_dec_ready <= ($urandom_range(99) >= stall_pct);
  always @(posedge clk) m_soft_ready <= ($urandom_range(99) >= soft_stall_pct);

  // Quiesce in bursts when asked for
  always @(posedge clk) begin
    if ($test$plusargs("quiesce") && $urandom_range(63) == 0) quiesce <= !quiesce;
  end

  // Accepted commands and the start estimate, for the reference
  logic [`PUD_ETA_W-1:0] eta_seen = '0;
  int accepted = 0;

  always @(posedge clk) begin
    if (results_fd != 0 && rst_n) begin
      if (s_cmd_valid && s_cmd_ready) begin
        $fdisplay(results_fd, "A %0d %0d", cycle, accepted);
        accepted++;
      end
      if (start_eta !== eta_seen) $fdisplay(results_fd, "E %0d %0h", cycle, start_eta);
      eta_seen <= start_eta;
    end
  end

  // Monitor
  // The header is compared with its time stamp left out, and for a governed
  // block also without the fields that depend on it (ITERS, STOP, CAP,
  // DURATION, CAPPED). Those go to the results file, and the beats are
  // compared with the snapshot of the iteration count that the block reports.
  int done_blocks = 0;
  int beat_index = 0;
  int first_beat_cycle = 0;
  int max_slots[2] = '{0, 0};
  int stamp_cycle;
  localparam [`PUD_DHDR_W-1:0] GOV_FIELDS = {
    {(`PUD_DHDR_W - 136) {1'b0}}, {63{1'b1}}, {73{1'b0}}
  };
  localparam [`PUD_DHDR_W-1:0] STAMP_FIELD = {
    {(`PUD_DHDR_W - 119) {1'b0}}, {32{1'b1}}, {87{1'b0}}
  };

  // Cycle whose TIME equals the stamp, between the send and the first beat
  function automatic int find_stamp(int from, int upto, logic [31:0] stamp);
    int found = -1;
    for (int c = from; c <= upto && c < time_hist.size(); c++) begin
      if (time_hist[c] == stamp) begin
        if (found >= 0) return -2;
        found = c;
      end
    end
    return found;
  endfunction

  always @(posedge clk) begin
    if (rst_n && m_dec_valid && m_dec_ready) begin
      block_t b;
      int iters;
      int expect_index;
      logic [`PUD_DHDR_W-1:0] mask;
      b = blocks[done_blocks];
      iters = m_dec_hdr[`PUD_DHDR_ITERS];
      blocks[done_blocks].iters = iters;
      expect_index = b.first_beat + beat_index;
      if (b.governed != 0) begin
        if (iters < 1 || iters > b.governed) begin
          $error("block %0d: %0d iterations, beyond the %0d that it runs without a cap",
                 done_blocks, iters, b.governed);
          errors++;
        end else begin
          expect_index = b.first_iter_beat + (iters - 1) * b.beats + beat_index;
        end
      end
      if (beat_index == 0) first_beat_cycle = cycle;
      if (m_dec_data !== beats[expect_index]) begin
        $error("block %0d beat %0d: got %h expected %h", done_blocks, beat_index, m_dec_data,
               beats[expect_index]);
        errors++;
      end
      if (m_dec_last !== (beat_index == b.beats - 1)) begin
        $error("block %0d beat %0d: last flag wrong", done_blocks, beat_index);
        errors++;
      end
      mask = ~STAMP_FIELD & ((b.governed != 0) ? ~GOV_FIELDS : '1);
      if ((m_dec_hdr & mask) !== (b.hdr & mask)) begin
        $error("block %0d: header %h expected %h (iterations %0d/%0d, stop %0d/%0d, duration %0d/%0d)",
               done_blocks, m_dec_hdr, b.hdr, m_dec_hdr[`PUD_DHDR_ITERS], b.hdr[`PUD_DHDR_ITERS],
               m_dec_hdr[`PUD_DHDR_STOP], b.hdr[`PUD_DHDR_STOP], m_dec_hdr[`PUD_DHDR_DURATION],
               b.hdr[`PUD_DHDR_DURATION]);
        errors++;
      end
      beat_index++;
      if (m_dec_last) begin
        stamp_cycle = find_stamp(b.send_cycle, first_beat_cycle, m_dec_hdr[`PUD_DHDR_T]);
        if (stamp_cycle < 0) begin
          $error("block %0d: time stamp %h is %s between its send and its first beat", done_blocks,
                 m_dec_hdr[`PUD_DHDR_T], stamp_cycle == -1 ? "no TIME" : "not one TIME");
          errors++;
        end
`ifndef PUD_NETLIST
        check_decisions(done_blocks, stamp_cycle, b);
`endif
        if (results_fd != 0)
          $fdisplay(results_fd, "R %0d %h %0d %0d %0d", done_blocks, m_dec_hdr, b.send_cycle,
                    first_beat_cycle, stamp_cycle);
        $display("block %0d done: iterations %0d stop %0d cap %0d duration %0d", done_blocks,
                 m_dec_hdr[`PUD_DHDR_ITERS], m_dec_hdr[`PUD_DHDR_STOP], m_dec_hdr[`PUD_DHDR_CAP],
                 m_dec_hdr[`PUD_DHDR_DURATION]);
        beat_index = 0;
        done_blocks++;
      end
    end
  end

  // Read slots per iteration with every row active
  // The count reads the engine's own registers, so a netlist run leaves it out.
  // A run whose vectors hold a block of every row with two iterations or more
  // must measure at least one iteration of that graph.
`ifndef PUD_NETLIST
  int slot_count = 0;
  int in_iter = 0;
  int measured[2] = '{0, 0};

  always @(posedge clk) begin
    if (dut.u_read.ctl_reg[0][1]) begin
      if (dut.u_read.ctl_reg[0][6]) begin
        if (in_iter) check_slots();
        slot_count = 0;
        in_iter = 1;
      end
      slot_count++;
    end else if (in_iter && !dut.decoding_reg) begin
      in_iter = 0;
    end
  end

  task automatic check_slots();
    int bg;
    int rows;
    int limit;
    bg = dut.cmd_reg[`PUD_ECMD_BG];
    rows = dut.cmd_reg[`PUD_ECMD_ROWS];
    if (rows == (bg ? 42 : 46)) begin
      limit = bg ? 197 + 12 : 316 + 12;
      measured[bg]++;
      if (slot_count > max_slots[bg]) max_slots[bg] = slot_count;
      if (slot_count > limit) begin
        $error("BG%0d iteration took %0d slots, limit %0d", bg + 1, slot_count, limit);
        errors++;
      end
    end
  endtask

  task automatic check_slots_measured();
    int expected[2] = '{0, 0};
    foreach (blocks[n]) begin
      int bg;
      bg = blocks[n].cmd[`PUD_ECMD_BG];
      if (blocks[n].cmd[`PUD_ECMD_ROWS] == (bg ? 42 : 46) && blocks[n].hdr[`PUD_DHDR_ITERS] > 1)
        expected[bg]++;
    end
    if (measured[0] + measured[1] == 0) begin
      $error("read slots: no iteration with every row active was measured");
      errors++;
    end
    for (int bg = 0; bg < 2; bg++) begin
      if (expected[bg] > 0 && measured[bg] == 0) begin
        $error("read slots: BG%0d has %0d blocks of every row, but no iteration was measured", bg + 1,
               expected[bg]);
        errors++;
      end
    end
    $display("read slots measured over %0d BG1 and %0d BG2 iterations", measured[0], measured[1]);
  endtask

  // Decision cycles
  // Every decision of a block, the stop and the ones that let it go on, must
  // fall at T_DEC + i T_ITER cycles after the cycle of its time stamp, with
  // both figures from the interface chapter's table (carried in the vectors).
  int decide_block = 0;
  int decide_at[int][$];
  int decisions_checked = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_stop.decide) begin
      decide_at[decide_block].push_back(cycle);
      if (dut.u_stop.stop) decide_block++;
    end
  end

  task automatic check_decisions(int index, int stamp_at, block_t b);
    int t_iter;
    t_iter = b.cmd[`PUD_ECMD_T_ITER];
    if (!decide_at.exists(index) || decide_at[index].size() != m_dec_hdr[`PUD_DHDR_ITERS]) begin
      $error("block %0d: %0d decisions for %0d iterations", index,
             decide_at.exists(index) ? decide_at[index].size() : 0, m_dec_hdr[`PUD_DHDR_ITERS]);
      errors++;
      return;
    end
    foreach (decide_at[index][i]) begin
      decisions_checked++;
      if (stamp_at >= 0 && decide_at[index][i] != stamp_at + b.t_dec + i * t_iter) begin
        $error("block %0d: decision %0d at %0d cycles after the stamp, expected %0d", index, i,
               decide_at[index][i] - stamp_at, b.t_dec + i * t_iter);
        errors++;
      end
    end
  endtask
`endif

  // Soft packets
  // Each packet is kept as it arrives and compared once the block's decoded
  // header has given its iteration count, which picks the expected lines of
  // a governed block. Every line, the last flag and the header are checked.
  typedef struct {
    logic [`PUD_SHDR_W-1:0] hdr;
    int first;
    int lines;
    int start_cycle;
    int end_cycle;
  } packet_t;

  packet_t packets[$];
  logic [255:0] got_lines[$];
  int soft_open = 0;
  int soft_checked = 0;
  int soft_lines_checked = 0;
  int soft_busy_cycles = 0;
  int soft_period_max = 0;
  int soft_period_limit = 0;

  always @(posedge clk) begin
    if (rst_n && m_soft_valid && m_soft_ready) begin
      packet_t p;
      if (!soft_open) begin
        p.hdr = m_soft_hdr;
        p.first = got_lines.size();
        p.lines = 0;
        p.start_cycle = cycle;
        if (packets.size() > 0 && cycle - packets[$].start_cycle > soft_period_max)
          soft_period_max = cycle - packets[$].start_cycle;
        packets.push_back(p);
        soft_open = 1;
      end
      if (m_soft_hdr !== packets[$].hdr) begin
        $error("soft packet %0d: header changed within the packet", packets.size() - 1);
        errors++;
      end
      got_lines.push_back(m_soft_data);
      packets[$].lines++;
      if (m_soft_last) begin
        packets[$].end_cycle = cycle;
        soft_open = 0;
      end
    end
  end

  task automatic check_soft();
    int packet = 0;
    foreach (blocks[n]) begin
      block_t b;
      logic [`PUD_SHDR_W-1:0] expect_hdr;
      int group;
      b = blocks[n];
      if (b.soft_groups == 0) continue;
      if (packet >= packets.size()) begin
        $error("block %0d: no soft packet", n);
        errors++;
        return;
      end
      expect_hdr = '0;
      expect_hdr[`PUD_SHDR_SLOT] = b.cmd[`PUD_ECMD_SLOT];
      expect_hdr[`PUD_SHDR_CB] = b.cmd[`PUD_ECMD_CB];
      expect_hdr[`PUD_SHDR_LAST_CB] = (b.cmd[`PUD_ECMD_CB] == b.cmd[`PUD_ECMD_C] - 1);
      expect_hdr[`PUD_SHDR_TAG] = b.cmd[`PUD_ECMD_TAG];
      if (packets[packet].hdr !== expect_hdr) begin
        $error("block %0d: soft header %h expected %h", n, packets[packet].hdr, expect_hdr);
        errors++;
      end
      if (packets[packet].lines != b.lines) begin
        $error("block %0d: %0d soft lines expected %0d", n, packets[packet].lines, b.lines);
        errors++;
      end
      group = (b.governed != 0) ? b.iters - 1 : 0;
      if (group < 0 || group >= b.soft_groups) begin
        $error("block %0d: no soft values for %0d iterations", n, b.iters);
        errors++;
      end else begin
        for (int i = 0; i < b.lines && i < packets[packet].lines; i++) begin
          soft_lines_checked++;
          if (got_lines[packets[packet].first+i] !== soft_lines[b.first_soft+group*b.lines+i]) begin
            $error("block %0d soft line %0d: got %h expected %h", n, i,
                   got_lines[packets[packet].first+i], soft_lines[b.first_soft+group*b.lines+i]);
            errors++;
          end
        end
      end
      soft_busy_cycles += packets[packet].end_cycle - packets[packet].start_cycle + 1;
      soft_checked++;
      packet++;
    end
    if (packet != packets.size()) begin
      $error("%0d soft packets for %0d blocks with SOFT", packets.size(), packet);
      errors++;
    end
    $display("soft packets checked: %0d, %0d lines in %0d cycles from first to last line", soft_checked,
             soft_lines_checked, soft_busy_cycles);
    // With +soft_span=N, every packet must go from its first line to its last
    // in no more than its lines and N cycles
    if ($value$plusargs("soft_span=%d", soft_period_limit)) begin
      int span_max = -1000;
      foreach (packets[k]) begin
        int span;
        span = packets[k].end_cycle - packets[k].start_cycle + 1 - packets[k].lines;
        if (span > span_max) span_max = span;
      end
      $display("soft packets: at most %0d cycles over their lines (limit %0d), starts at most %0d cycles apart",
               span_max, soft_period_limit, soft_period_max);
      if (packets.size() == 0 || span_max > soft_period_limit) begin
        $error("soft packet %0d cycles over its lines, limit %0d", span_max, soft_period_limit);
        errors++;
      end
    end
  endtask

  always @(posedge clk) begin
    if (stat_valid) $display("decode: %0d iterations in %0d cycles", stat_iters, stat_cycles);
  end

  initial begin
    if (!$value$plusargs("vectors=%s", vec_path)) vec_path = "build/engine/engine.vec";
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 20;
    if (!$value$plusargs("soft_stall=%d", soft_stall_pct)) soft_stall_pct = stall_pct;
    void'($value$plusargs("time_start=%h", time_start));
    void'($value$plusargs("jump_block=%d", jump_block));
    void'($value$plusargs("jump_delay=%d", jump_delay));
    void'($value$plusargs("jump=%h", jump_amount));
    if ($value$plusargs("results=%s", results_path)) begin
      results_fd = $fopen(results_path, "w");
      if (results_fd == 0) $fatal(1, "cannot write %s", results_path);
      $fdisplay(results_fd, "S 0 %0h", time_start);
    end
    time_now = time_start;
    read_vectors();
    $display("%0d blocks, %0d lines, %0d beats", blocks.size(), lines.size(), beats.size());
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    fork
      send_blocks();
    join_none
    // Read the plusarg once, since a plusarg test inside a wait fails to build in Verilator
    expect_soft = $test$plusargs("expect_soft");
    fork
      begin
        wait (done_blocks == blocks.size() && (idle || !expect_soft));
        repeat (10) @(posedge clk);
      end
      begin
        repeat (400000) @(posedge clk);
        $error("timeout with %0d of %0d blocks done", done_blocks, blocks.size());
        errors++;
      end
    join_any
    if (!idle) begin
      $error("engine not idle at the end");
      errors++;
    end
`ifndef PUD_NETLIST
    $display("slots per iteration with all rows: BG1 %0d, BG2 %0d", max_slots[0], max_slots[1]);
    if (!$test$plusargs("no_slot_check")) check_slots_measured();
    $display("decisions checked against the timing table: %0d", decisions_checked);
    if (decisions_checked == 0) begin
      $error("no decision was checked");
      errors++;
    end
    // the r2 schedule writes one column one and two cycles apart
    $display("re-reads forwarded from the write one cycle ahead: %0d, two cycles ahead: %0d",
             dut.u_engine_chk.near_hits, dut.u_engine_chk.far_hits);
    if ($test$plusargs("expect_r2") &&
        (dut.u_engine_chk.near_hits == 0 || dut.u_engine_chk.far_hits == 0)) begin
      $error("no same-column writes one and two cycles apart");
      errors++;
    end
`endif
    check_soft();
    if (expect_soft && soft_checked == 0) begin
      $error("no soft packet was checked");
      errors++;
    end
    if (results_fd != 0) $fclose(results_fd);
    if (errors == 0) $display("engine test passed: %0d blocks", blocks.size());
    else $error("engine test failed: %0d errors", errors);
    $finish;
  end

endmodule
