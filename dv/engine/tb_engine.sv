// Engine testbench: drives vector blocks and compares the decoded stream
`include "pud_defs.vh"

module tb_engine;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  string vec_path;
  int seed;
  int stall_pct;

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
  wire idle;
  wire stat_valid;
  wire [`PUD_ITER_W-1:0] stat_iters;
  wire [15:0] stat_cycles;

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
      .quiesce    (quiesce),
      .idle       (idle),
      .stat_valid (stat_valid),
      .stat_iters (stat_iters),
      .stat_cycles(stat_cycles)
  );

  // Vectors
  typedef struct {
    logic [`PUD_ECMD_W-1:0] cmd;
    logic [`PUD_DHDR_W-1:0] hdr;
    int first_line;
    int lines;
    int first_beat;
    int beats;
  } block_t;

  block_t blocks[$];
  logic [255:0] lines[$];
  logic [63:0] beats[$];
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
        void'($fscanf(fd, "%h %d %d %h", cmd, nlines, nbeats, hdr));
        b.cmd = cmd;
        b.hdr = hdr;
        b.lines = nlines;
        b.beats = nbeats;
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

  // Quiesce in bursts when asked for
  always @(posedge clk) begin
    if ($test$plusargs("quiesce") && $urandom_range(63) == 0) quiesce <= !quiesce;
  end

  // Monitor
  int done_blocks = 0;
  int beat_index = 0;
  int max_slots[2] = '{0, 0};

  always @(posedge clk) begin
    if (rst_n && m_dec_valid && m_dec_ready) begin
      block_t b;
      b = blocks[done_blocks];
      if (m_dec_data !== beats[b.first_beat+beat_index]) begin
        $error("block %0d beat %0d: got %h expected %h", done_blocks, beat_index, m_dec_data,
               beats[b.first_beat+beat_index]);
        errors++;
      end
      if (m_dec_last !== (beat_index == b.beats - 1)) begin
        $error("block %0d beat %0d: last flag wrong", done_blocks, beat_index);
        errors++;
      end
      if (m_dec_hdr !== b.hdr) begin
        $error("block %0d: header %h expected %h (iterations %0d/%0d, stop %0d/%0d)",
               done_blocks, m_dec_hdr, b.hdr, m_dec_hdr[`PUD_DHDR_ITERS], b.hdr[`PUD_DHDR_ITERS],
               m_dec_hdr[`PUD_DHDR_STOP], b.hdr[`PUD_DHDR_STOP]);
        errors++;
      end
      beat_index++;
      if (m_dec_last) begin
        $display("block %0d done: iterations %0d stop %0d", done_blocks,
                 m_dec_hdr[`PUD_DHDR_ITERS], m_dec_hdr[`PUD_DHDR_STOP]);
        beat_index = 0;
        done_blocks++;
      end
    end
  end

  // Read slots per iteration with every row active
  // The count reads the engine's own registers, so a netlist run leaves it out.
`ifndef PUD_NETLIST
  int slot_count = 0;
  int in_iter = 0;
  logic [`PUD_ECMD_W-1:0] cur_cmd;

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
      if (slot_count > max_slots[bg]) max_slots[bg] = slot_count;
      if (slot_count > limit) begin
        $error("BG%0d iteration took %0d slots, limit %0d", bg + 1, slot_count, limit);
        errors++;
      end
    end
  endtask
`endif

  always @(posedge clk) begin
    if (stat_valid) $display("decode: %0d iterations in %0d cycles", stat_iters, stat_cycles);
  end

  initial begin
    if (!$value$plusargs("vectors=%s", vec_path)) vec_path = "build/engine/engine.vec";
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 20;
    read_vectors();
    $display("%0d blocks, %0d lines, %0d beats", blocks.size(), lines.size(), beats.size());
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    fork
      send_blocks();
    join_none
    fork
      begin
        wait (done_blocks == blocks.size());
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
    // the r2 schedule writes one column one and two cycles apart
    $display("re-reads forwarded from the write one cycle ahead: %0d, two cycles ahead: %0d",
             dut.u_engine_chk.near_hits, dut.u_engine_chk.far_hits);
    if ($test$plusargs("expect_r2") &&
        (dut.u_engine_chk.near_hits == 0 || dut.u_engine_chk.far_hits == 0)) begin
      $error("no same-column writes one and two cycles apart");
      errors++;
    end
`endif
    if (errors == 0) $display("engine test passed: %0d blocks", blocks.size());
    else $error("engine test failed: %0d errors", errors);
    $finish;
  end

endmodule
