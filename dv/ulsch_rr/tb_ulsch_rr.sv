// UL-SCH rate recovery against the reference vectors
`include "pud_defs.vh"

module tb_ulsch_rr;

  parameter LLR_LANES = 16;
  localparam CNT_W = $clog2(LLR_LANES + 1);
  localparam MAX_JOBS = 256;
  localparam MAX_LLRS = 1 << 20;
  localparam MAX_LINES = 1 << 16;
  localparam TIMEOUT = 2000000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  // Ports
  reg                             s_job_valid;
  wire                            s_job_ready;
  reg  [         `PUD_LJOB_W-1:0] s_job_data;
  reg                             s_llr_valid;
  wire                            s_llr_ready;
  reg  [LLR_LANES*`PUD_LLR_W-1:0] s_llr_data;
  reg  [               CNT_W-1:0] s_llr_cnt;
  reg                             s_llr_last;
  wire                            m_cbl_valid;
  reg                             m_cbl_ready;
  wire [         `PUD_LINE_W-1:0] m_cbl_data;
  wire                            m_cbl_touched;
  wire                            m_cbl_last;
  reg                             quiesce;
  wire                            idle;

  pud_ulsch_rr
`ifndef PUD_NETLIST
  #(
      .LLR_LANES(LLR_LANES)
  )
`endif
  dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_job_valid  (s_job_valid),
      .s_job_ready  (s_job_ready),
      .s_job_data   (s_job_data),
      .s_llr_valid  (s_llr_valid),
      .s_llr_ready  (s_llr_ready),
      .s_llr_data   (s_llr_data),
      .s_llr_cnt    (s_llr_cnt),
      .s_llr_last   (s_llr_last),
      .m_cbl_valid  (m_cbl_valid),
      .m_cbl_ready  (m_cbl_ready),
      .m_cbl_data   (m_cbl_data),
      .m_cbl_touched(m_cbl_touched),
      .m_cbl_last   (m_cbl_last),
      .quiesce      (quiesce),
      .idle         (idle)
  );

  // Vectors
  logic   [`PUD_LJOB_W-1:0] jobs          [ 0:MAX_JOBS-1];
  logic   [            7:0] llrs          [ 0:MAX_LLRS-1];
  logic   [`PUD_LINE_W+1:0] lines         [0:MAX_LINES-1];
  logic   [           31:0] sizes         [          0:2];
  integer                   job_end       [ 0:MAX_JOBS-1];
  integer                   num_jobs;
  integer                   num_llrs;
  integer                   num_lines;

  // Traffic state
  integer                   errors = 0;
  integer                   cycle = 0;
  integer                   job_index;
  integer                   llr_index;
  integer                   llr_job;
  integer                   line_index;
  integer                   valid_percent;
  integer                   ready_percent;
  integer                   full_groups;
  bit                       checking;
  bit                       timed;
  integer                   timed_cycles;
  integer                   timed_stalls;
  integer                   rate_limit;
  integer                   rate_accepted;
  integer                   rate_start_stalls;
  integer                   rate_cycles;
  integer                   rate_stalls;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors < 20) $error("cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic integer block_llrs(input logic [`PUD_LJOB_W-1:0] record);
    integer c;
    integer c_e0;
    c = record[`PUD_LJOB_C];
    c_e0 = record[`PUD_LJOB_C_E0];
    return c_e0 * record[`PUD_LJOB_E0] + (c - c_e0) * record[`PUD_LJOB_E1];
  endfunction

  task automatic restart_traffic();
    job_index = 0;
    llr_index = 0;
    llr_job = 0;
    line_index = 0;
    s_job_valid <= 1'b0;
    s_llr_valid <= 1'b0;
  endtask

  // Next job record, offered as soon as the previous one is taken
  task automatic drive_job();
    if (s_job_valid && !s_job_ready) return;
    if (job_index < num_jobs && ($urandom % 100) < valid_percent) begin
      s_job_valid <= 1'b1;
      s_job_data  <= jobs[job_index];
      job_index++;
    end else begin
      s_job_valid <= 1'b0;
    end
  endtask

  // Next LLR group with a random length, never across a job end
  task automatic drive_llr();
    integer count;
    integer room;
    logic [LLR_LANES*`PUD_LLR_W-1:0] data;
    if (s_llr_valid && !s_llr_ready) return;
    if (llr_job < num_jobs && ($urandom % 100) < valid_percent) begin
      room  = job_end[llr_job] - llr_index;
      count = (($urandom % 100) < full_groups) ? LLR_LANES : 1 + $urandom % LLR_LANES;
      if (count > room) count = room;
      for (int lane = 0; lane < LLR_LANES; lane++) begin
        data[lane*8+:8] = (lane < count) ? llrs[llr_index+lane] : 8'($urandom);
      end
      s_llr_data  <= data;
      s_llr_valid <= 1'b1;
      s_llr_cnt   <= count[CNT_W-1:0];
      s_llr_last  <= count == room;
      llr_index += count;
      if (count == room) llr_job++;
    end else begin
      s_llr_valid <= 1'b0;
      s_llr_data  <= 'x;
    end
  endtask

  // Scoreboard of the line handshake on the edge that just passed
  task automatic score();
    logic [`PUD_LINE_W+1:0] expect_line;
    if (!(m_cbl_valid && m_cbl_ready && rst_n)) return;
    if (!checking) return;
    if (line_index >= num_lines) begin
      check(1'b0, "line beyond the expected count");
      return;
    end
    expect_line = lines[line_index];
    if ({m_cbl_last, m_cbl_touched, m_cbl_data} !== expect_line) begin
      check(1'b0, $sformatf(
            "line %0d: got last %0b touched %0b data %h, expected %h",
            line_index,
            m_cbl_last,
            m_cbl_touched,
            m_cbl_data,
            expect_line
            ));
    end
    line_index++;
  endtask

  task automatic run_cycles(input integer limit, input bit stop_when_done);
    for (int step = 0; step < limit; step++) begin
      @(posedge clk);
      cycle++;
      score();
      if (timed && llr_job == num_jobs - 1) begin
        timed_cycles++;
        if (s_llr_valid && !s_llr_ready) timed_stalls++;
      end
      if (s_llr_valid && rate_accepted >= jobs[0][`PUD_LJOB_E0]) begin
        rate_cycles++;
        if (!s_llr_ready) rate_stalls++;
      end else if (s_llr_valid && !s_llr_ready) begin
        rate_start_stalls++;
      end
      if (s_llr_valid && s_llr_ready) rate_accepted += int'(s_llr_cnt);
      if (stop_when_done && line_index == num_lines && idle && !s_llr_valid && !s_job_valid) begin
        return;
      end
      drive_job();
      drive_llr();
      m_cbl_ready <= ($urandom % 100) < ready_percent;
    end
  endtask

  task automatic run_all(input string phase);
    run_cycles(TIMEOUT, 1'b1);
    check(line_index == num_lines, $sformatf("%s: %0d of %0d lines", phase, line_index, num_lines));
    check(idle, $sformatf("%s: not idle at the end", phase));
    $display("%s: %0d lines checked by cycle %0d", phase, line_index, cycle);
  endtask

  initial begin
    string  vec;
    integer total;
    if (!$value$plusargs("vec=%s", vec)) vec = "build/ulsch_rr/vec";
    $readmemh({vec, "/sizes.hex"}, sizes);
    num_jobs  = sizes[0];
    num_llrs  = sizes[1];
    num_lines = sizes[2];
    $readmemh({vec, "/jobs.hex"}, jobs);
    $readmemh({vec, "/llr.hex"}, llrs);
    $readmemh({vec, "/lines.hex"}, lines);
    total = 0;
    for (int j = 0; j < num_jobs; j++) begin
      total += block_llrs(jobs[j]);
      job_end[j] = total;
    end
    if (total != num_llrs || num_jobs == 0) $fatal(1, "vector sizes disagree");

    s_job_valid = 1'b0;
    s_job_data = '0;
    s_llr_valid = 1'b0;
    s_llr_data = '0;
    s_llr_cnt = '0;
    s_llr_last = 1'b0;
    m_cbl_ready = 1'b0;
    quiesce = 1'b0;
    checking = 1'b1;
    timed = 1'b0;
    timed_cycles = 0;
    timed_stalls = 0;
    rate_accepted = 0;
    rate_start_stalls = 0;
    rate_cycles = 0;
    rate_stalls = 0;
    restart_traffic();

    // Rate check: one job at full rate, counted after its first block
    if ($value$plusargs("rate_limit=%d", rate_limit)) begin
      integer blocks;
      repeat (2) @(posedge clk);
      rst_n <= 1'b1;
      valid_percent = 100;
      ready_percent = 100;
      full_groups = 100;
      run_all("rate");
      blocks = int'(jobs[0][`PUD_LJOB_C]) - 1;
      $display("rate: Qm %0d, %0d stall cycles in the first block, then %0d in %0d cycles of %0d blocks",
               jobs[0][`PUD_LJOB_QM], rate_start_stalls, rate_stalls, rate_cycles, blocks);
      $display("rate: %0.2f stall cycles per block, %0d allowed", real'(rate_stalls) / blocks,
               rate_limit);
      check(blocks > 0 && rate_stalls <= rate_limit * blocks, "input stalls above the limit");
      if (errors == 0) $display("tb_ulsch_rr LLR_LANES=%0d: rate clean", LLR_LANES);
      else $error("tb_ulsch_rr: %0d errors", errors);
      $finish;
    end

    // Ports stay quiet in reset even with traffic offered
    repeat (2) @(posedge clk);
    s_job_valid <= 1'b1;
    s_job_data  <= jobs[0];
    m_cbl_ready <= 1'b1;
    repeat (2) @(posedge clk);
    check(!s_job_ready && !s_llr_ready && !m_cbl_valid, "handshake during reset");
    s_job_valid <= 1'b0;
    @(posedge clk);

    // Phase 1: random gaps and backpressure
    rst_n <= 1'b1;
    valid_percent = 80;
    ready_percent = 60;
    full_groups   = 70;
    run_all("backpressure");

    // Phase 2: reset in mid-traffic, then traffic from the first cycle after it
    restart_traffic();
    valid_percent = 90;
    ready_percent = 80;
    checking = 1'b0;
    run_cycles(3000 + $urandom % 3000, 1'b0);
    rst_n <= 1'b0;
    @(posedge clk);
    cycle++;
    restart_traffic();
    @(posedge clk);
    cycle++;
    check(!s_job_ready && !s_llr_ready && !m_cbl_valid, "handshake during reset in traffic");
    checking = 1'b1;
    rst_n <= 1'b1;
    drive_job();
    drive_llr();
    for (int step = 0; step < 4000; step++) begin
      @(posedge clk);
      cycle++;
      score();
      drive_job();
      drive_llr();
      m_cbl_ready <= ($urandom % 100) < ready_percent;
      quiesce <= ($urandom % 50) == 0;
    end
    quiesce <= 1'b0;
    run_all("after reset");

    // Phase 3: full rate, the last job timed
    restart_traffic();
    valid_percent = 100;
    ready_percent = 100;
    full_groups = 100;
    timed = 1'b1;
    run_all("full rate");
    $display("timed job: %0d cycles, %0d input stall cycles", timed_cycles, timed_stalls);
    check(timed_stalls * 100 <= timed_cycles * 6, "input stalls above 6% on the full-rate job");

    if (errors == 0) $display("tb_ulsch_rr LLR_LANES=%0d: scoreboard clean", LLR_LANES);
    else $error("tb_ulsch_rr: %0d scoreboard errors", errors);
    $finish;
  end

endmodule
