// One selection rule of the UCI demultiplexer
//
// Takes every D-th member of an ordered candidate set, up to CNT members,
// for one group of REs per cycle. Gap counts the members still to skip before
// the next pick and left the picks still allowed. The first stage works out,
// for every gap below GROUP, the candidates that gap would align with, so the
// second stage only selects one table row by the current gap and steps the
// two counters. A restart loads the counters while the first group of a
// symbol is in the first stage.
module pud_uci_pick #(
    parameter GROUP = 8,
    parameter RE_W  = 12
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    input  wire             in_restart,
    input  wire [ RE_W-1:0] in_cnt,
    input  wire [ RE_W-1:0] in_step,
    input  wire [GROUP-1:0] in_cand,
    output reg  [GROUP-1:0] out_pick
);

  localparam RANK_W = $clog2(GROUP + 1);
  localparam SLOT_W = (GROUP > 1) ? $clog2(GROUP) : 1;
  localparam ROW_W = GROUP * RANK_W;
  localparam [RE_W-1:0] GROUP_RE = GROUP[RE_W-1:0];
  localparam [RANK_W-1:0] GROUP_RANK = GROUP[RANK_W-1:0];

  // Step tables, built at elaboration and indexed by gap row, rank or member
  // count, and step column. A step of GROUP or more has only offset 0 on its
  // grid below GROUP, like a step of 0, so both use column 0.
  localparam TOTALS = GROUP + 1;
  localparam GRID_BITS = GROUP * GROUP * GROUP;
  localparam SUM_BITS = GROUP * TOTALS * GROUP * RANK_W;

  // Rank on the grid of the row
  function [GRID_BITS-1:0] grid_table;
    input integer unused;
    integer row;
    integer value;
    integer column;
    integer k;
    begin
      grid_table = {GRID_BITS{1'b0}};
      for (row = 0; row < GROUP; row = row + 1) begin
        for (value = 0; value < GROUP; value = value + 1) begin
          for (column = 0; column < GROUP; column = column + 1) begin
            for (k = 0; k < GROUP; k = k + 1) begin
              if (row + k * column == value) grid_table[GROUP*(GROUP*row+value)+column] = 1'b1;
            end
          end
        end
      end
    end
  endfunction

  // Aligned ranks of the row before this one
  function [GRID_BITS*RANK_W-1:0] ahead_table;
    input integer unused;
    integer row;
    integer value;
    integer column;
    integer k;
    reg [RANK_W-1:0] ahead;
    begin
      ahead_table = {GRID_BITS * RANK_W{1'b0}};
      for (row = 0; row < GROUP; row = row + 1) begin
        for (value = 0; value < GROUP; value = value + 1) begin
          for (column = 0; column < GROUP; column = column + 1) begin
            ahead = {RANK_W{1'b0}};
            for (k = 1; k < GROUP; k = k + 1) begin
              if (column > 0 && row + k * column <= value) ahead = k[RANK_W-1:0];
            end
            ahead_table[RANK_W*(GROUP*(GROUP*row+value)+column)+:RANK_W] = ahead;
          end
        end
      end
    end
  endfunction

  // Aligned count of the row among this many members
  function [SUM_BITS-1:0] count_table;
    input integer unused;
    integer row;
    integer total;
    integer column;
    integer k;
    reg [RANK_W-1:0] count;
    begin
      count_table = {SUM_BITS{1'b0}};
      for (row = 0; row < GROUP; row = row + 1) begin
        for (total = 0; total < TOTALS; total = total + 1) begin
          for (column = 0; column < GROUP; column = column + 1) begin
            count = {{(RANK_W - 1) {1'b0}}, row < total};
            for (k = 1; k < GROUP; k = k + 1) begin
              if (column > 0 && row + k * column < total) count = k[RANK_W-1:0] + 1'b1;
            end
            count_table[RANK_W*(GROUP*(TOTALS*row+total)+column)+:RANK_W] = count;
          end
        end
      end
    end
  endfunction

  // Gap after a group of this many members
  function [SUM_BITS-1:0] gap_table;
    input integer unused;
    integer row;
    integer total;
    integer column;
    integer k;
    reg [RANK_W-1:0] last;
    reg [RANK_W-1:0] gap;
    begin
      gap_table = {SUM_BITS{1'b0}};
      for (row = 0; row < GROUP; row = row + 1) begin
        for (total = 0; total < TOTALS; total = total + 1) begin
          for (column = 0; column < GROUP; column = column + 1) begin
            last = row[RANK_W-1:0];
            for (k = 1; k < GROUP; k = k + 1) begin
              if (column > 0 && row + k * column < total) last = last + column[RANK_W-1:0];
            end
            gap = (row < total) ? last + column[RANK_W-1:0] - total[RANK_W-1:0] :
                row[RANK_W-1:0] - total[RANK_W-1:0];
            gap_table[RANK_W*(GROUP*(TOTALS*row+total)+column)+:RANK_W] = gap;
          end
        end
      end
    end
  endfunction

  localparam [GRID_BITS-1:0] GRID_TABLE = grid_table(0);
  localparam [GRID_BITS*RANK_W-1:0] AHEAD_TABLE = ahead_table(0);
  localparam [SUM_BITS-1:0] COUNT_TABLE = count_table(0);
  localparam [SUM_BITS-1:0] GAP_TABLE = gap_table(0);

  // Ranks of the candidates
  reg     [ ROW_W-1:0] rank;
  reg     [RANK_W-1:0] members;
  integer              i;
  always @* begin
    members = {RANK_W{1'b0}};
    for (i = 0; i < GROUP; i = i + 1) begin
      rank[RANK_W*i+:RANK_W] = members;
      members = members + {{(RANK_W - 1) {1'b0}}, in_cand[i]};
    end
  end

  wire                short_step = (in_step < GROUP_RE);
  wire    [ RE_W-1:0] members_re = {{(RE_W - RANK_W) {1'b0}}, members};

  // Step column, one-hot
  reg     [GROUP-1:0] column_hot;
  integer             column;
  always @* begin
    for (column = 0; column < GROUP; column = column + 1) begin
      column_hot[column] = short_step ? (in_step[SLOT_W-1:0] == column[SLOT_W-1:0]) : (column == 0);
    end
  end

  // Table columns of this step. They hang off the step register alone, in
  // parallel with the ranks, so the rank side only meets them in an AND-OR.
  reg     [        GROUP*GROUP-1:0] grid_at;
  reg     [        GROUP*ROW_W-1:0] ahead_at;
  reg     [GROUP*TOTALS*RANK_W-1:0] count_at;
  reg     [GROUP*TOTALS*RANK_W-1:0] gap_at;
  integer                           row;
  integer                           value;
  always @* begin
    grid_at  = {GROUP * GROUP{1'b0}};
    ahead_at = {GROUP * ROW_W{1'b0}};
    count_at = {GROUP * TOTALS * RANK_W{1'b0}};
    gap_at   = {GROUP * TOTALS * RANK_W{1'b0}};
    for (row = 0; row < GROUP; row = row + 1) begin
      for (column = 0; column < GROUP; column = column + 1) begin
        for (value = 0; value < GROUP; value = value + 1) begin
          grid_at[GROUP*row+value] = grid_at[GROUP*row+value] ||
              (column_hot[column] && GRID_TABLE[GROUP*(GROUP*row+value)+column]);
          ahead_at[ROW_W*row+RANK_W*value+:RANK_W] = ahead_at[ROW_W*row+RANK_W*value+:RANK_W] |
              ({RANK_W{column_hot[column]}} & AHEAD_TABLE[RANK_W*(GROUP*(GROUP*row+value)+column)+:RANK_W]);
        end
        for (value = 0; value < TOTALS; value = value + 1) begin
          count_at[RANK_W*(TOTALS*row+value)+:RANK_W] = count_at[RANK_W*(TOTALS*row+value)+:RANK_W] |
              ({RANK_W{column_hot[column]}} & COUNT_TABLE[RANK_W*(GROUP*(TOTALS*row+value)+column)+:RANK_W]);
          gap_at[RANK_W*(TOTALS*row+value)+:RANK_W] = gap_at[RANK_W*(TOTALS*row+value)+:RANK_W] |
              ({RANK_W{column_hot[column]}} & GAP_TABLE[RANK_W*(GROUP*(TOTALS*row+value)+column)+:RANK_W]);
        end
      end
    end
  end

  // Table rows, one per gap below GROUP. A short step keeps the gap below the
  // step, so the whole walk of such a step sits in these rows.
  reg     [GROUP*GROUP-1:0] row_aligned;
  reg     [GROUP*ROW_W-1:0] row_ahead;
  reg     [      ROW_W-1:0] row_count;
  reg     [      ROW_W-1:0] row_gap;
  reg     [     RANK_W-1:0] this_rank;
  reg                       rank_hit;
  integer                   j;
  always @* begin
    row_aligned = {GROUP * GROUP{1'b0}};
    row_ahead   = {GROUP * ROW_W{1'b0}};
    row_count   = {ROW_W{1'b0}};
    row_gap     = {ROW_W{1'b0}};
    for (row = 0; row < GROUP; row = row + 1) begin
      for (j = 0; j < GROUP; j = j + 1) begin
        this_rank = rank[RANK_W*j+:RANK_W];
        for (value = 0; value < GROUP; value = value + 1) begin
          rank_hit = in_cand[j] && (this_rank == value[RANK_W-1:0]);
          row_aligned[GROUP*row+j] = row_aligned[GROUP*row+j] || (rank_hit && grid_at[GROUP*row+value]);
          row_ahead[ROW_W*row+RANK_W*j+:RANK_W] = row_ahead[ROW_W*row+RANK_W*j+:RANK_W] |
              ({RANK_W{rank_hit}} & ahead_at[ROW_W*row+RANK_W*value+:RANK_W]);
        end
      end
      for (value = 0; value < TOTALS; value = value + 1) begin
        row_count[RANK_W*row+:RANK_W] = row_count[RANK_W*row+:RANK_W] |
            ({RANK_W{members == value[RANK_W-1:0]}} & count_at[RANK_W*(TOTALS*row+value)+:RANK_W]);
        row_gap[RANK_W*row+:RANK_W] = row_gap[RANK_W*row+:RANK_W] |
            ({RANK_W{members == value[RANK_W-1:0]}} & gap_at[RANK_W*(TOTALS*row+value)+:RANK_W]);
      end
    end
  end

  // Table stage
  reg                   table_valid_reg;
  reg                   short_reg;
  reg [     RANK_W-1:0] members_reg;
  reg [       RE_W-1:0] members_re_reg;
  reg [       RE_W-1:0] step_after_reg;
  reg [GROUP*GROUP-1:0] row_aligned_reg;
  reg [GROUP*ROW_W-1:0] row_ahead_reg;
  reg [      ROW_W-1:0] row_count_reg;
  reg [      ROW_W-1:0] row_gap_reg;

  always @(posedge clk) begin
    if (!rst_n) table_valid_reg <= 1'b0;
    else table_valid_reg <= in_valid;
  end

  always @(posedge clk) begin
    if (in_valid) begin
      short_reg       <= short_step;
      members_reg     <= members;
      members_re_reg  <= members_re;
      step_after_reg  <= in_step - members_re;
      row_aligned_reg <= row_aligned;
      row_ahead_reg   <= row_ahead;
      row_count_reg   <= row_count;
      row_gap_reg     <= row_gap;
    end
  end

  // Row select by the current gap
  reg [RE_W-1:0] gap_reg;
  reg [RE_W-1:0] left_reg;

  wire [SLOT_W-1:0] slot = gap_reg[SLOT_W-1:0];
  wire [RANK_W-1:0] gap_low = gap_reg[RANK_W-1:0];
  wire in_table = short_reg ? (gap_low < GROUP_RANK) : (gap_reg < GROUP_RE);
  wire [GROUP-1:0] aligned = in_table ? row_aligned_reg[GROUP*slot+:GROUP] : {GROUP{1'b0}};
  wire [RANK_W-1:0] count = in_table ? row_count_reg[RANK_W*slot+:RANK_W] : {RANK_W{1'b0}};
  wire [ROW_W-1:0] aligned_ahead = row_ahead_reg[ROW_W*slot+:ROW_W];

  // Picks are the aligned candidates before the count runs out
  wire left_none = (left_reg == {RE_W{1'b0}});
  wire left_many = (left_reg >= GROUP_RE);
  integer k;
  always @* begin
    for (k = 0; k < GROUP; k = k + 1) begin
      out_pick[k] = aligned[k] && !left_none &&
          (left_many || {{(RE_W - RANK_W) {1'b0}}, aligned_ahead[RANK_W*k+:RANK_W]} < left_reg);
    end
  end

  // The gap follows the aligned candidates and ignores the count, because it
  // no longer matters once the count has run out. A short step keeps the gap
  // below GROUP, so its next value comes from the table.
  wire [RANK_W-1:0] short_gap_next = in_table ? row_gap_reg[RANK_W*slot+:RANK_W] : (gap_low - members_reg);
  wire long_aligned = (gap_reg < members_re_reg);
  wire [RE_W-1:0] long_gap_next = long_aligned ? (gap_reg + step_after_reg) : (gap_reg - members_re_reg);
  wire [RE_W:0] left_less = {1'b0, left_reg} - {{(RE_W - RANK_W + 1) {1'b0}}, count};
  wire [RE_W-1:0] left_next = left_less[RE_W] ? {RE_W{1'b0}} : left_less[RE_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      gap_reg  <= {RE_W{1'b0}};
      left_reg <= {RE_W{1'b0}};
    end else if (in_valid && in_restart) begin
      gap_reg  <= {RE_W{1'b0}};
      left_reg <= in_cnt;
    end else if (table_valid_reg) begin
      gap_reg  <= short_reg ? {{(RE_W - RANK_W) {1'b0}}, short_gap_next} : long_gap_next;
      left_reg <= left_next;
    end
  end

endmodule
