// Soft buffer and packer testbench: copies APP images and compares every soft line
`include "pud_defs.vh"

module tb_soft #(
    parameter Z_LANES = 384
);

  localparam ZC_W = $clog2(Z_LANES + 1);

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  string case_path;
  int ready_pct;
  int errors = 0;

  reg copy_start = 1'b0;
  reg bg = 1'b0;
  reg [ZC_W-1:0] zc = '0;
  reg [13:0] kp = '0;
  reg [13:0] f = '0;
  reg [14:0] nf_len = '0;
  reg [`PUD_SHDR_W-1:0] hdr = '0;
  wire free;
  wire idle;
  wire copy_rd_valid;
  wire [6:0] copy_rd_col;
  reg [Z_LANES*10-1:0] copy_rd_data;
  wire m_soft_valid;
  reg m_soft_ready = 1'b0;
  wire [`PUD_LINE_W-1:0] m_soft_data;
  wire m_soft_last;
  wire [`PUD_SHDR_W-1:0] m_soft_hdr;

  pud_ldpc_soft #(
      .Z_LANES(Z_LANES),
      .ZC_W   (ZC_W)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .copy_start   (copy_start),
      .bg           (bg),
      .zc           (zc),
      .kp           (kp),
      .f            (f),
      .nf_len       (nf_len),
      .hdr          (hdr),
      .free         (free),
      .idle         (idle),
      .copy_rd_valid(copy_rd_valid),
      .copy_rd_col  (copy_rd_col),
      .copy_rd_data (copy_rd_data),
      .m_soft_valid (m_soft_valid),
      .m_soft_ready (m_soft_ready),
      .m_soft_data  (m_soft_data),
      .m_soft_last  (m_soft_last),
      .m_soft_hdr   (m_soft_hdr)
  );

  // Cases
  typedef struct {
    logic bg;
    int zc;
    int kp;
    int f;
    int nf_len;
    logic [`PUD_SHDR_W-1:0] hdr;
    int first_column;
    int first_line;
    int lines;
  } case_t;

  case_t cases[$];
  logic [Z_LANES*10-1:0] columns[$];
  logic [255:0] expect_lines[$];

  task automatic read_cases();
    int fd;
    string tag;
    int bg_in, slot, cb, c, tag_value;
    logic [Z_LANES*10-1:0] column;
    logic [255:0] line;
    case_t k;
    fd = $fopen(case_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", case_path);
    while (!$feof(fd)) begin
      void'($fscanf(fd, "%s", tag));
      if (tag == "E") break;
      if (tag != "C") $fatal(1, "bad record %s", tag);
      void'($fscanf(fd, "%d %d %d %d %d %d %d %d %d %d", bg_in, k.zc, k.kp, k.f, k.nf_len, slot, cb, c,
                    tag_value, k.lines));
      k.bg = bg_in[0];
      k.hdr = '0;
      k.hdr[`PUD_SHDR_SLOT] = slot;
      k.hdr[`PUD_SHDR_CB] = cb;
      k.hdr[`PUD_SHDR_LAST_CB] = (cb == c - 1);
      k.hdr[`PUD_SHDR_TAG] = tag_value;
      k.first_column = columns.size();
      k.first_line = expect_lines.size();
      for (int i = 0; i < 68; i++) begin
        void'($fscanf(fd, "%s %h", tag, column));
        columns.push_back(column);
      end
      for (int i = 0; i < k.lines; i++) begin
        void'($fscanf(fd, "%s %h", tag, line));
        expect_lines.push_back(line);
      end
      cases.push_back(k);
    end
    $fclose(fd);
  endtask

  // APP re-read port: address registered, then the read
  int image = 0;
  reg [6:0] read_col_reg;

  always @(posedge clk) begin
    read_col_reg <= copy_rd_col;
    copy_rd_data <= columns[cases[image].first_column+read_col_reg];
  end

  // Copies, each as soon as the buffer is free or after a random gap
  task automatic send_cases();
    foreach (cases[n]) begin
      while (!free || $urandom_range(3) == 0) @(posedge clk);
      image = n;
      copy_start <= 1'b1;
      bg         <= cases[n].bg;
      zc         <= cases[n].zc;
      kp         <= cases[n].kp;
      f          <= cases[n].f;
      nf_len     <= cases[n].nf_len;
      hdr        <= cases[n].hdr;
      @(posedge clk);
      copy_start <= 1'b0;
      bg         <= 1'bx;
      zc         <= 'x;
      kp         <= 'x;
      f          <= 'x;
      nf_len     <= 'x;
      hdr        <= 'x;
      @(posedge clk);
    end
  endtask

  always @(posedge clk) m_soft_ready <= ($urandom_range(99) < ready_pct);

  // Monitor
  int done_cases = 0;
  int line_index = 0;
  int lines_checked = 0;

  always @(posedge clk) begin
    if (rst_n && m_soft_valid && m_soft_ready) begin
      case_t k;
      if (done_cases >= cases.size()) begin
        $error("soft line past the last case");
        errors++;
      end else begin
        k = cases[done_cases];
        lines_checked++;
        if (m_soft_data !== expect_lines[k.first_line+line_index]) begin
          $error("case %0d (BG%0d Zc %0d K' %0d F %0d NF_LEN %0d) line %0d: got %h expected %h", done_cases,
                 k.bg + 1, k.zc, k.kp, k.f, k.nf_len, line_index, m_soft_data,
                 expect_lines[k.first_line+line_index]);
          errors++;
        end
        if (m_soft_hdr !== k.hdr) begin
          $error("case %0d line %0d: header %h expected %h", done_cases, line_index, m_soft_hdr, k.hdr);
          errors++;
        end
        if (m_soft_last !== (line_index == k.lines - 1)) begin
          $error("case %0d line %0d: last flag %b", done_cases, line_index, m_soft_last);
          errors++;
        end
        line_index++;
        if (m_soft_last) begin
          line_index = 0;
          done_cases++;
        end
      end
    end
  end

  // Rate: lines per cycle from the first line of a packet to its last, with
  // the stream always ready
  // the stream always ready. With Zc a multiple of 32 from 64 up, a packet
  // must take no more than its lines and two cycles for the filler gap.
  int busy_cycles = 0;
  int packet_cycles = 0;
  int in_packet = 0;
  int seamless_checked = 0;
  int packet_case = 0;

  always @(posedge clk) begin
    if (rst_n && m_soft_valid && m_soft_ready && !in_packet) begin
      in_packet = 1;
      packet_cycles = 0;
      packet_case = done_cases;
    end
    if (in_packet) begin
      busy_cycles++;
      packet_cycles++;
    end
    if (rst_n && m_soft_valid && m_soft_ready && m_soft_last) begin
      in_packet = 0;
      if (ready_pct >= 100 && cases[packet_case].zc % 32 == 0 && cases[packet_case].zc >= 64) begin
        seamless_checked++;
        if (packet_cycles > cases[packet_case].lines + 2) begin
          $error("case %0d (Zc %0d): %0d lines took %0d cycles", packet_case, cases[packet_case].zc,
                 cases[packet_case].lines, packet_cycles);
          errors++;
        end
      end
    end
  end

  initial begin
    if (!$value$plusargs("cases=%s", case_path)) $fatal(1, "no +cases");
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 70;
    read_cases();
    $display("%0d cases, %0d lines", cases.size(), expect_lines.size());
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    fork
      send_cases();
    join_none
    fork
      wait (done_cases == cases.size());
      begin
        repeat (400000) @(posedge clk);
        $error("timeout with %0d of %0d cases done", done_cases, cases.size());
        errors++;
      end
    join_any
    repeat (4) @(posedge clk);
    if (!idle) begin
      $error("soft path not idle at the end");
      errors++;
    end
    $display("soft lines checked: %0d, %0d cycles from first to last line of each packet", lines_checked,
             busy_cycles);
    if (ready_pct >= 100) begin
      $display("packets of Zc a multiple of 32 from 64 up, within their lines and two cycles: %0d",
               seamless_checked);
      if (seamless_checked == 0) begin
        $error("no packet with Zc a multiple of 32 from 64 up");
        errors++;
      end
    end
    if (lines_checked == 0 || lines_checked != expect_lines.size()) begin
      $error("%0d lines checked of %0d", lines_checked, expect_lines.size());
      errors++;
    end
    if (errors == 0) $display("soft test passed: %0d cases", cases.size());
    else $error("soft test failed: %0d errors", errors);
    $finish;
  end

endmodule
