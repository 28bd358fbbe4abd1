// Row flush of the polar triangle staging buffer
//
// For each 16-column group we prepare the top row and its e index while the
// group's first columns are written, then walk the rows from the top down to
// row 0 and read up to two complete rows per cycle. A row is complete when the
// committed write position of the ingest has passed its last column in the
// group, or when the ingest has left the group.
`include "pud_defs.vh"

module pud_uci_rr_flush (
    input  wire         clk,
    input  wire         rst_n,
    // Group opened by the ingest
    input  wire         open_valid,
    input  wire         open_buf,
    input  wire [  2:0] open_group,
    input  wire [  7:0] open_t,
    input  wire [  7:0] open_ie,
    input  wire [  7:0] open_ce,
    // Committed write position of the ingest
    input  wire [  1:0] closed,
    input  wire         pos_valid,
    input  wire         pos_buf,
    input  wire [  7:0] pos_col,
    input  wire [  7:0] pos_row,
    output wire [  1:0] buf_release,
    // Staging bank reads
    output reg  [ 63:0] bank_rd_en,
    output reg  [383:0] bank_rd_addr,
    input  wire [511:0] bank_rd_data,
    // Row runs, slot 0 from an even row, slot 1 from an odd row
    input  wire         run_allow,
    input  wire         seg_done,
    output wire [  1:0] run_valid,
    output wire [ 27:0] run_e,
    output wire [  9:0] run_n,
    output wire [255:0] run_values,
    output wire         run_seg_end,
    output wire         busy
);

  localparam BANKS = 64;
  localparam DESC_W = 1 + 3 + 8 + 8 + 8 + 1 + 8 + 14 + 8 + 8;

  // Group descriptors: the top row, its e index and the last columns of the
  // top two rows are prepared while the first columns of the group are
  // written
  reg              desc0_valid_reg;
  reg              desc0_buf_reg;
  reg [       2:0] desc0_group_reg;
  reg [       7:0] desc0_t_reg;
  reg [       7:0] desc0_ie_reg;
  reg [       7:0] desc0_ce_reg;
  reg              desc1_valid_reg;
  reg              desc1_buf_reg;
  reg [       2:0] desc1_group_reg;
  reg [       7:0] desc1_t_reg;
  reg [       7:0] desc1_ie_reg;
  reg [       7:0] desc1_ce_reg;
  reg [       7:0] desc1_top_reg;
  reg              desc2_valid_reg;
  reg [DESC_W-1:0] desc2_data_reg;

  function automatic [7:0] row_end;
    input [7:0] row;
    input [7:0] t;
    input [7:0] ie;
    input [7:0] ce;
    input [7:0] last;
    reg [7:0] end_col;
    begin
      end_col = (row == ie) ? ce : t - 8'd1 - row;
      row_end = (end_col < last) ? end_col : last;
    end
  endfunction

  wire [7:0] group_first = {1'b0, desc0_group_reg, 4'd0};
  wire [7:0] top_full = desc0_t_reg - 8'd1 - group_first;
  wire [7:0] top_short = (top_full < desc0_ie_reg - 8'd1) ? top_full : desc0_ie_reg - 8'd1;
  wire [7:0] top_row = (desc0_ce_reg >= group_first) ? desc0_ie_reg : top_short;
  wire [8:0] top_factor = {desc1_t_reg, 1'b0} - desc1_top_reg + 9'd1;
  // verilator lint_off UNUSEDSIGNAL
  // The product is even and below 2^15
  wire [16:0] top_product = {9'd0, desc1_top_reg} * {8'd0, top_factor};
  wire [7:0] last_col = desc1_t_reg - 8'd1;
  // verilator lint_on UNUSEDSIGNAL
  wire [13:0] top_e = top_product[14:1] + {7'd0, desc1_group_reg, 4'd0};
  wire desc1_last = (desc1_group_reg == last_col[6:4]);
  wire [7:0] desc1_group_last = {1'b0, desc1_group_reg, 4'hf};
  wire [7:0] top_end = row_end(
      desc1_top_reg, desc1_t_reg, desc1_ie_reg, desc1_ce_reg, desc1_group_last
  );
  wire [7:0] below_end = row_end(
      desc1_top_reg - 8'd1, desc1_t_reg, desc1_ie_reg, desc1_ce_reg, desc1_group_last
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      desc0_valid_reg <= 1'b0;
      desc1_valid_reg <= 1'b0;
      desc2_valid_reg <= 1'b0;
    end else begin
      desc0_valid_reg <= open_valid;
      desc1_valid_reg <= desc0_valid_reg;
      desc2_valid_reg <= desc1_valid_reg;
    end
  end

  always @(posedge clk) begin
    desc0_buf_reg <= open_buf;
    desc0_group_reg <= open_group;
    desc0_t_reg <= open_t;
    desc0_ie_reg <= open_ie;
    desc0_ce_reg <= open_ce;
    desc1_buf_reg <= desc0_buf_reg;
    desc1_group_reg <= desc0_group_reg;
    desc1_t_reg <= desc0_t_reg;
    desc1_ie_reg <= desc0_ie_reg;
    desc1_ce_reg <= desc0_ce_reg;
    desc1_top_reg <= top_row;
    desc2_data_reg <= {
      desc1_buf_reg,
      desc1_group_reg,
      desc1_t_reg,
      desc1_ie_reg,
      desc1_ce_reg,
      desc1_last,
      desc1_top_reg,
      top_e,
      top_end,
      below_end
    };
  end

  // Two-entry descriptor queue with pointers, so the late end of a group
  // only moves the read pointer and the wide entries load on the early push
  reg [DESC_W-1:0] desc_mem_reg[0:1];
  reg [1:0] desc_full_reg;
  reg desc_wr_reg;
  reg desc_rd_reg;
  wire desc_valid = desc_full_reg[desc_rd_reg];
  wire desc_pop;
  wire [DESC_W-1:0] desc_data = desc_mem_reg[desc_rd_reg];
  // At most two groups are open, so the queue never overflows and its ready
  // is only watched by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  wire desc_ready = !desc_full_reg[desc_wr_reg];
  // Top row and last columns of the entry that becomes the head when the
  // current one leaves
  wire [DESC_W-1:0] load_entry = desc_full_reg[!desc_rd_reg] ? desc_mem_reg[!desc_rd_reg] :
      desc2_data_reg;
  wire [7:0] load_top = load_entry[37:30];
  wire [15:0] load_ends = load_entry[15:0];
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_full_reg <= 2'b00;
      desc_wr_reg   <= 1'b0;
      desc_rd_reg   <= 1'b0;
    end else begin
      if (desc2_valid_reg) begin
        desc_full_reg[desc_wr_reg] <= 1'b1;
        desc_wr_reg <= !desc_wr_reg;
      end
      if (desc_pop) begin
        desc_full_reg[desc_rd_reg] <= 1'b0;
        desc_rd_reg <= !desc_rd_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (desc2_valid_reg) desc_mem_reg[desc_wr_reg] <= desc2_data_reg;
  end

  // Flush of the oldest group
  wire        fl_buf = desc_data[DESC_W-1];
  wire [ 2:0] fl_group = desc_data[DESC_W-2-:3];
  wire [ 7:0] fl_t = desc_data[DESC_W-5-:8];
  wire [ 7:0] fl_ie = desc_data[DESC_W-13-:8];
  wire [ 7:0] fl_ce = desc_data[DESC_W-21-:8];
  wire        fl_last = desc_data[38];
  // verilator lint_off UNUSEDSIGNAL
  // The top row, its length and its last columns reach the flush through the
  // row and head registers
  wire [ 7:0] fl_top = desc_data[37:30];
  wire [13:0] fl_top_e = desc_data[29:16];
  // verilator lint_on UNUSEDSIGNAL

  reg         fl_loaded_reg;
  reg  [13:0] fl_e_reg;
  reg         end_pending_reg;

  // Row registers: rows a and b of the next flush and their last columns in
  // the group, so the flush decision starts from registers
  reg  [ 7:0] row_a_reg;
  reg  [ 7:0] end_a_reg;
  reg  [ 7:0] end_b_reg;

  // Side and top-row length of the head entry, kept beside the row registers
  // so the length steps start from registers rather than the queue's read mux
  reg  [ 7:0] head_t_reg;
  reg  [13:0] head_top_e_reg;

  wire [ 7:0] row_a = row_a_reg;
  wire [13:0] e_a = fl_loaded_reg ? fl_e_reg : head_top_e_reg;
  wire [ 7:0] row_b = row_a - 8'd1;
  // Rows a and b hold T - row_a + 1 and T - row_a + 2 values, so both next
  // lengths come from one difference, side by side
  wire [ 8:0] row_gap = {1'b0, head_t_reg - row_a};
  wire [13:0] e_b = e_a - {5'd0, row_gap + 9'd1};
  wire [13:0] e_c = e_a - {4'd0, row_gap, 1'b0} - 14'd3;
  wire [ 7:0] group_last = {1'b0, fl_group, 4'hf};


  function row_complete;
    input [7:0] row;
    input [7:0] end_col;
    input left;
    input here;
    input [7:0] write_col;
    input [7:0] write_row;
    begin
      row_complete = left || (here && ((write_col > end_col) ||
                                       (write_col == end_col && write_row > row)));
    end
  endfunction

  wire [7:0] end_a = end_a_reg;
  wire [7:0] end_b = end_b_reg;
  wire pos_here = pos_valid && (pos_buf == fl_buf);
  wire done_a = row_complete(row_a, end_a, closed[fl_buf], pos_here, pos_col, pos_row);
  // Row b is row a less one, so its row test needs no subtraction
  wire done_b = closed[fl_buf] || (pos_here && ((pos_col > end_b) ||
                                                (pos_col == end_b && pos_row >= row_a)));
  wire fl_go = desc_valid && run_allow && !end_pending_reg;
  wire flush_a = fl_go && done_a;
  wire flush_b = flush_a && (row_a != 8'd0) && done_b;
  wire group_done = flush_a && ((row_a == 8'd0) || (row_a == 8'd1 && done_b));

  assign desc_pop = group_done;
  assign buf_release = {group_done && fl_buf, group_done && !fl_buf};

  always @(posedge clk) begin
    if (!rst_n) begin
      fl_loaded_reg   <= 1'b0;
      end_pending_reg <= 1'b0;
    end else begin
      if (group_done) fl_loaded_reg <= 1'b0;
      else if (flush_a) fl_loaded_reg <= 1'b1;
      if (group_done && fl_last) end_pending_reg <= 1'b1;
      else if (seg_done) end_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (flush_b) fl_e_reg <= e_c;
    else if (flush_a) fl_e_reg <= e_b;
  end

  // Next rows: the top of the group that loads into the head, or two or one
  // rows down, with the last columns formed beside the decision
  wire [7:0] end_down2 = row_end(row_a - 8'd2, fl_t, fl_ie, fl_ce, group_last);
  wire [7:0] end_down3 = row_end(row_a - 8'd3, fl_t, fl_ie, fl_ce, group_last);

  always @(posedge clk) begin
    if (desc_pop || !desc_valid) begin
      row_a_reg <= load_top;
      head_t_reg <= load_entry[DESC_W-5-:8];
      head_top_e_reg <= load_entry[29:16];
      end_a_reg <= load_ends[15:8];
      end_b_reg <= load_ends[7:0];
    end else if (flush_b) begin
      row_a_reg <= row_a - 8'd2;
      end_a_reg <= end_down2;
      end_b_reg <= end_down3;
    end else if (flush_a) begin
      row_a_reg <= row_b;
      end_a_reg <= end_b_reg;
      end_b_reg <= end_down2;
    end
  end

  // Staging reads go out a cycle after the decision, from registers of
  // their own, so the macro pins do not load the decision logic. Row a takes
  // the banks whose phase (bank index less column, modulo 4) is its row
  // modulo 4, and row b the phase below. Each phase has four kept copies of
  // its read address, one per column group of four banks, because one
  // register cannot drive all sixteen macros of a phase in time.
  localparam ADDR_COPIES = 4;

  reg [3:0] read_en_reg;
  wire [6*4*ADDR_COPIES-1:0] read_addr;
  integer phase;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_en_reg <= 4'd0;
    end else begin
      for (phase = 0; phase < 4; phase = phase + 1) begin
        read_en_reg[phase] <= (flush_a && row_a[1:0] == phase[1:0]) ||
            (flush_b && row_b[1:0] == phase[1:0]);
      end
    end
  end

  genvar addr_copy;
  genvar addr_phase;
  generate
    for (addr_copy = 0; addr_copy < ADDR_COPIES; addr_copy = addr_copy + 1) begin : g_addr_copy
      for (addr_phase = 0; addr_phase < 4; addr_phase = addr_phase + 1) begin : g_addr_phase
        (* keep *) reg [5:0] read_addr_reg;

        always @(posedge clk) begin
          read_addr_reg <= (row_a[1:0] == addr_phase) ? {fl_buf, row_a[6:2]} :
              {fl_buf, row_b[6:2]};
        end

        assign read_addr[(addr_copy*4+addr_phase)*6+:6] = read_addr_reg;
      end
    end
  endgenerate

  reg [1:0] bank_phase;
  integer bank;

  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      bank_phase = bank[1:0] - bank[5:4];
      bank_rd_en[bank] = read_en_reg[bank_phase];
      bank_rd_addr[bank*6+:6] = read_addr[({bank[3:2], bank_phase})*6+:6];
    end
  end

  // Run metadata, one stage with the read command and one with the data
  reg        cmd_a_valid_reg;
  reg        cmd_b_valid_reg;
  reg [ 3:0] cmd_a_row_reg;
  reg [13:0] cmd_a_e_reg;
  reg [13:0] cmd_b_e_reg;
  reg [ 4:0] cmd_a_n_reg;
  reg [ 4:0] cmd_b_n_reg;
  reg        cmd_end_reg;
  reg        run_a_valid_reg;
  reg        run_b_valid_reg;
  reg [ 3:0] run_a_row_reg;
  reg [13:0] run_a_e_reg;
  reg [13:0] run_b_e_reg;
  reg [ 4:0] run_a_n_reg;
  reg [ 4:0] run_b_n_reg;
  reg        run_end_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_a_valid_reg <= 1'b0;
      cmd_b_valid_reg <= 1'b0;
      cmd_end_reg <= 1'b0;
      run_a_valid_reg <= 1'b0;
      run_b_valid_reg <= 1'b0;
      run_end_reg <= 1'b0;
    end else begin
      cmd_a_valid_reg <= flush_a;
      cmd_b_valid_reg <= flush_b;
      cmd_end_reg <= group_done && fl_last;
      run_a_valid_reg <= cmd_a_valid_reg;
      run_b_valid_reg <= cmd_b_valid_reg;
      run_end_reg <= cmd_end_reg;
    end
  end

  always @(posedge clk) begin
    cmd_a_row_reg <= row_a[3:0];
    cmd_a_e_reg   <= e_a;
    cmd_b_e_reg   <= e_b;
    cmd_a_n_reg   <= end_a[4:0] - {fl_group[0], 4'd0} + 5'd1;
    cmd_b_n_reg   <= end_b[4:0] - {fl_group[0], 4'd0} + 5'd1;
    run_a_row_reg <= cmd_a_row_reg;
    run_a_e_reg   <= cmd_a_e_reg;
    run_b_e_reg   <= cmd_b_e_reg;
    run_a_n_reg   <= cmd_a_n_reg;
    run_b_n_reg   <= cmd_b_n_reg;
  end

  // Column k of a row sits in bank (k mod 4, (row + k) mod 16)
  reg [127:0] values_a;
  reg [127:0] values_b;
  reg [3:0] bank_low;
  integer column;

  always @(*) begin
    for (column = 0; column < 16; column = column + 1) begin
      bank_low = run_a_row_reg + column[3:0];
      values_a[column*8+:8] = bank_rd_data[{column[1:0], bank_low}*8+:8];
      bank_low = run_a_row_reg + column[3:0] - 4'd1;
      values_b[column*8+:8] = bank_rd_data[{column[1:0], bank_low}*8+:8];
    end
  end

  wire a_odd = run_a_row_reg[0];

  assign run_valid = a_odd ? {run_a_valid_reg, run_b_valid_reg} : {run_b_valid_reg, run_a_valid_reg};
  assign run_e = a_odd ? {run_a_e_reg, run_b_e_reg} : {run_b_e_reg, run_a_e_reg};
  assign run_n = a_odd ? {run_a_n_reg, run_b_n_reg} : {run_b_n_reg, run_a_n_reg};
  assign run_values = a_odd ? {values_a, values_b} : {values_b, values_a};
  assign run_seg_end = run_end_reg;

  assign busy = desc_valid || desc0_valid_reg || desc1_valid_reg || desc2_valid_reg ||
      cmd_a_valid_reg || run_a_valid_reg || end_pending_reg;

endmodule
