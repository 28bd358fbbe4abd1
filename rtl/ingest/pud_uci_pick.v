// One selection rule of the UCI demultiplexer
//
// Takes every D-th member of an ordered candidate set, up to CNT members,
// for one group of REs per cycle. The set restarts on the first group of a
// symbol, and gap counts the members still to skip before the next pick.
// A step of at least GROUP gives at most one pick per group. A shorter step
// keeps gap below the step, so that case runs on narrow numbers. The state is
// restarted when the first group of a symbol enters the stage before this
// one, which keeps the restart out of the gap loop.
module pud_uci_pick #(
    parameter GROUP = 8,
    parameter RE_W  = 12
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    input  wire             next_valid,
    input  wire             next_restart,
    input  wire [ RE_W-1:0] next_cnt,
    input  wire [ RE_W-1:0] in_step,
    input  wire [GROUP-1:0] in_cand,
    output reg  [GROUP-1:0] out_pick
);

  localparam RANK_W = $clog2(GROUP + 1);
  localparam SLOT_W = (GROUP > 1) ? $clog2(GROUP) : 1;
  localparam [RE_W-1:0] GROUP_RE = GROUP[RE_W-1:0];

  reg     [        RE_W-1:0] gap_reg;
  reg     [        RE_W-1:0] left_reg;

  // Group figures that do not depend on the loop
  reg     [GROUP*RANK_W-1:0] rank;
  reg     [      RANK_W-1:0] members;
  reg     [       GROUP-1:0] on_grid;
  integer                    i;
  integer                    m;
  always @* begin
    members = {RANK_W{1'b0}};
    for (i = 0; i < GROUP; i = i + 1) begin
      rank[RANK_W*i+:RANK_W] = members;
      members = members + {{(RANK_W - 1) {1'b0}}, in_cand[i]};
    end
    on_grid = {GROUP{1'b0}};
    for (i = 0; i < GROUP; i = i + 1) begin
      for (m = 0; m < GROUP; m = m + 1) begin
        if ({{RANK_W{1'b0}}, in_step} * m[RE_W+RANK_W-1:0] == i[RE_W+RANK_W-1:0]) on_grid[i] = 1'b1;
      end
    end
  end

  wire                 short_step = (in_step < GROUP_RE);
  wire    [RANK_W-1:0] step_low = in_step[RANK_W-1:0];
  wire    [  RE_W-1:0] members_re = {{(RE_W - RANK_W) {1'b0}}, members};
  wire    [  RE_W-1:0] step_after = in_step - members_re;
  wire    [RANK_W-1:0] step_less = step_low - members;

  // Loop state
  wire    [  RE_W-1:0] gap = gap_reg;
  wire    [  RE_W-1:0] left = left_reg;
  wire    [RANK_W-1:0] gap_low = gap[RANK_W-1:0];
  wire                 left_many = (left >= GROUP_RE);
  wire                 left_none = (left == {RE_W{1'b0}});

  reg     [ GROUP-1:0] aligned;
  reg     [SLOT_W-1:0] distance;
  reg     [RANK_W-1:0] taken;
  reg     [RANK_W-1:0] ahead;
  reg     [RANK_W-1:0] last_rank;
  reg     [RANK_W-1:0] this_rank;
  integer              j;
  always @* begin
    aligned  = {GROUP{1'b0}};
    distance = {SLOT_W{1'b0}};
    for (j = 0; j < GROUP; j = j + 1) begin
      this_rank = rank[RANK_W*j+:RANK_W];
      if (short_step) begin
        distance   = this_rank[SLOT_W-1:0] - gap_low[SLOT_W-1:0];
        aligned[j] = in_cand[j] && (this_rank >= gap_low) && on_grid[distance];
      end else begin
        aligned[j] = in_cand[j] && ({{(RE_W - RANK_W) {1'b0}}, this_rank} == gap);
      end
    end

    // Picks are the aligned candidates before the count runs out. Counting
    // the aligned ones ahead of each position, rather than the picks, keeps
    // this a parallel prefix instead of a ripple through the group.
    ahead = {RANK_W{1'b0}};
    last_rank = {RANK_W{1'b0}};
    for (j = 0; j < GROUP; j = j + 1) begin
      out_pick[j] = aligned[j] && !left_none &&
          (left_many || {{(RE_W - RANK_W) {1'b0}}, ahead} < left);
      ahead = ahead + {{(RANK_W - 1) {1'b0}}, aligned[j]};
      if (aligned[j]) last_rank = rank[RANK_W*j+:RANK_W];
    end
    taken = (left_many || {{(RE_W - RANK_W) {1'b0}}, ahead} <= left) ? ahead : left[RANK_W-1:0];
  end

  // The gap follows the aligned candidates and ignores the count, because it
  // no longer matters once the count has run out. That keeps the count off
  // the gap loop. A short step keeps gap below GROUP, so its update fits in
  // RANK_W bits.
  wire              any_aligned = |aligned;
  wire [RANK_W-1:0] short_gap_next = any_aligned ? (last_rank + step_less) : (gap_low - members);
  wire [  RE_W-1:0] long_gap_next = any_aligned ? (gap + step_after) : (gap - members_re);

  always @(posedge clk) begin
    if (!rst_n) begin
      gap_reg  <= {RE_W{1'b0}};
      left_reg <= {RE_W{1'b0}};
    end else if (next_valid && next_restart) begin
      gap_reg  <= {RE_W{1'b0}};
      left_reg <= next_cnt;
    end else if (in_valid) begin
      gap_reg  <= short_step ? {{(RE_W - RANK_W) {1'b0}}, short_gap_next} : long_gap_next;
      left_reg <= left - {{(RE_W - RANK_W) {1'b0}}, taken};
    end
  end

endmodule
