// Engine stop bound, seen at the engine's ports
//
// We number blocks in command order and give each one a start, the last of
// three events: its final ld line plus the channel buffer's fill lag, the
// decision of the block before it, and the drain of the block two before it
// (whose output buffer the block before it waits for), and when the block
// before it has SOFT, the end of the soft packet ahead of that block's own
// (whose soft buffer it waits for). The decision must then
// come within ITER_LIMIT x (edges of its active rows + 12) + N_col + Kb +
// STOP_MARGIN cycles of that start, and no earlier than one pass over its
// active edges. From the engine's own load end it must come within
// ITER_LIMIT x (edges + 12) + Kb + LOAD_MARGIN cycles, the bound of the
// formal proof.
`include "pud_defs.vh"

module pud_engine_stop_chk #(
    parameter STOP_MARGIN = 58,
    parameter FILL_MARGIN = 8,
    parameter LOAD_MARGIN = 54
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   s_cmd_valid,
    input wire                   s_cmd_ready,
    input wire [`PUD_ECMD_W-1:0] s_cmd_data,
    input wire                   s_ld_valid,
    input wire                   s_ld_ready,
    input wire                   s_ld_last,
    input wire                   m_dec_valid,
    input wire                   m_dec_ready,
    input wire                   m_dec_last,
    input wire                   m_soft_valid,
    input wire                   m_soft_ready,
    input wire                   m_soft_last,
    input wire                   stat_valid,
    input wire [`PUD_ITER_W-1:0] stat_iters,
    input wire                   load_done
);

  localparam SLOTS = 8;
  localparam SLOT_W = 3;
  localparam COUNT_W = 16;
  localparam TIME_W = 32;
  localparam IDLE_LIMIT = 12;

  // Edges of the first ROWS rows of each base graph
  function automatic [8:0] active_edges(input bg2, input [5:0] rows);
    reg [8:0] bg1_edges[0:46];
    reg [8:0] bg2_edges[0:42];
    begin
      bg1_edges = '{
          0, 19, 38, 57, 76, 79, 87, 96, 103, 113, 122, 129, 137, 144, 150, 157,
          164, 170, 176, 182, 188, 194, 200, 205, 210, 216, 221, 226, 230, 235, 240, 245,
          250, 255, 260, 265, 270, 275, 279, 284, 289, 293, 298, 302, 307, 312, 316
      };
      bg2_edges = '{
          0, 8, 18, 26, 36, 40, 46, 52, 58, 62, 67, 72, 77, 81, 86, 91, 95, 100, 105,
          109, 113, 117, 121, 124, 128, 132, 135, 140, 143, 147, 150, 155, 158, 162,
          166, 170, 174, 178, 181, 185, 189, 193, 197
      };
      if (bg2) active_edges = bg2_edges[(rows > 6'd42) ? 6'd42 : rows];
      else active_edges = bg1_edges[(rows > 6'd46) ? 6'd46 : rows];
    end
  endfunction

  // Per-block limits, taken with the command
  wire cmd_bg2 = s_cmd_data[`PUD_ECMD_BG];
  wire [5:0] cmd_rows = s_cmd_data[`PUD_ECMD_ROWS];
  wire [`PUD_ITER_W-1:0] cmd_iter_limit = s_cmd_data[`PUD_ECMD_ITER_LIMIT];
  wire [8:0] cmd_edges = active_edges(cmd_bg2, cmd_rows);
  wire [6:0] cmd_columns = cmd_bg2 ? 7'd52 : 7'd68;
  wire [4:0] cmd_kb = cmd_bg2 ? 5'd10 : 5'd22;
  wire [TIME_W-1:0] cmd_bound = cmd_iter_limit * (cmd_edges + IDLE_LIMIT) + cmd_columns + cmd_kb + STOP_MARGIN;
  wire [TIME_W-1:0] cmd_least = cmd_columns + cmd_edges;
  wire [TIME_W-1:0] cmd_fill_lag = cmd_columns + FILL_MARGIN;
  wire [TIME_W-1:0] cmd_load_bound = cmd_iter_limit * (cmd_edges + IDLE_LIMIT) + cmd_kb + LOAD_MARGIN;
  wire [TIME_W-1:0] cmd_load_least = cmd_kb + 8;

  // Event counts and times
  reg [TIME_W-1:0] now_reg;
  reg [COUNT_W-1:0] cmd_count_reg;
  reg [COUNT_W-1:0] loaded_count_reg;
  reg [COUNT_W-1:0] decided_count_reg;
  reg [COUNT_W-1:0] drained_count_reg;
  reg [TIME_W-1:0] bound[0:SLOTS-1];
  reg [TIME_W-1:0] least[0:SLOTS-1];
  reg [TIME_W-1:0] fill_lag[0:SLOTS-1];
  reg [TIME_W-1:0] load_bound[0:SLOTS-1];
  reg [TIME_W-1:0] load_least[0:SLOTS-1];
  reg [8:0] edges[0:SLOTS-1];
  reg decoding_reg;
  reg [TIME_W-1:0] load_time_reg;
  reg [`PUD_ITER_W-1:0] iter_limit[0:SLOTS-1];
  reg [TIME_W-1:0] loaded_time[0:SLOTS-1];
  reg [TIME_W-1:0] decided_time_reg;
  reg [TIME_W-1:0] drained_time[0:SLOTS-1];
  reg [TIME_W-1:0] slack_reg;
  reg soft_block[0:SLOTS-1];
  reg [COUNT_W-1:0] soft_index[0:SLOTS-1];
  reg [COUNT_W-1:0] soft_cmd_count_reg;
  reg [COUNT_W-1:0] soft_end_count_reg;
  reg [TIME_W-1:0] soft_end_time[0:SLOTS-1];

  // Head block: the next one to be decided
  wire [COUNT_W-1:0] head = decided_count_reg;
  wire [SLOT_W-1:0] head_slot = head[SLOT_W-1:0];
  wire [SLOT_W-1:0] older_slot = head_slot - 2'd2;
  wire head_loaded = (loaded_count_reg != head);
  wire older_drained = (head < 2) || (drained_count_reg > head - 2'd2);
  wire [SLOT_W-1:0] prior_slot = head_slot - 1'b1;
  wire prior_waits = (head >= 1) && soft_block[prior_slot] && (soft_index[prior_slot] != 0);
  wire [COUNT_W-1:0] prior_packet = soft_index[prior_slot] - 1'b1;
  wire soft_released = !prior_waits || (soft_end_count_reg > prior_packet);
  wire head_started = head_loaded && older_drained && soft_released;

  // The earliest start for the lower bound, the latest for the upper one
  reg [TIME_W-1:0] head_after;
  reg [TIME_W-1:0] head_start;
  always @(*) begin
    head_after = {TIME_W{1'b0}};
    if (head != 0) head_after = decided_time_reg;
    if (head >= 2 && drained_time[older_slot] > head_after) head_after = drained_time[older_slot];
    if (prior_waits && soft_end_time[prior_packet[SLOT_W-1:0]] > head_after)
      head_after = soft_end_time[prior_packet[SLOT_W-1:0]];
    head_start = loaded_time[head_slot] + fill_lag[head_slot];
    if (head_after > head_start) head_start = head_after;
    if (loaded_time[head_slot] > head_after) head_after = loaded_time[head_slot];
  end

  wire head_due = head_started && (now_reg >= head_start);
  wire [TIME_W-1:0] elapsed = now_reg - head_start;
  wire [TIME_W-1:0] decode_time = now_reg - head_after;
  wire [TIME_W-1:0] head_bound = bound[head_slot];
  wire [TIME_W-1:0] head_least = least[head_slot];
  wire [`PUD_ITER_W-1:0] head_iter_limit = iter_limit[head_slot];

  wire cmd_take = s_cmd_valid && s_cmd_ready;
  wire ld_done = s_ld_valid && s_ld_ready && s_ld_last;
  wire drain = m_dec_valid && m_dec_ready && m_dec_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      now_reg           <= {TIME_W{1'b0}};
      cmd_count_reg     <= {COUNT_W{1'b0}};
      loaded_count_reg  <= {COUNT_W{1'b0}};
      decided_count_reg <= {COUNT_W{1'b0}};
      drained_count_reg <= {COUNT_W{1'b0}};
      soft_cmd_count_reg <= {COUNT_W{1'b0}};
      soft_end_count_reg <= {COUNT_W{1'b0}};
      decided_time_reg  <= {TIME_W{1'b0}};
      slack_reg         <= {TIME_W{1'b1}};
      decoding_reg      <= 1'b0;
    end else begin
      if (load_done) begin
        decoding_reg  <= 1'b1;
        load_time_reg <= now_reg;
      end else if (stat_valid) begin
        decoding_reg <= 1'b0;
      end
      now_reg <= now_reg + 1'b1;
      if (cmd_take) begin
        bound[cmd_count_reg[SLOT_W-1:0]]      <= cmd_bound;
        least[cmd_count_reg[SLOT_W-1:0]]      <= cmd_least;
        fill_lag[cmd_count_reg[SLOT_W-1:0]]   <= cmd_fill_lag;
        load_bound[cmd_count_reg[SLOT_W-1:0]] <= cmd_load_bound;
        load_least[cmd_count_reg[SLOT_W-1:0]] <= cmd_load_least;
        edges[cmd_count_reg[SLOT_W-1:0]]      <= cmd_edges;
        iter_limit[cmd_count_reg[SLOT_W-1:0]] <= cmd_iter_limit;
        soft_block[cmd_count_reg[SLOT_W-1:0]] <= s_cmd_data[`PUD_ECMD_SOFT];
        soft_index[cmd_count_reg[SLOT_W-1:0]] <= soft_cmd_count_reg;
        if (s_cmd_data[`PUD_ECMD_SOFT]) soft_cmd_count_reg <= soft_cmd_count_reg + 1'b1;
        cmd_count_reg                         <= cmd_count_reg + 1'b1;
      end
      if (ld_done) begin
        loaded_time[loaded_count_reg[SLOT_W-1:0]] <= now_reg;
        loaded_count_reg                          <= loaded_count_reg + 1'b1;
      end
      if (stat_valid) begin
        decided_time_reg  <= now_reg;
        decided_count_reg <= decided_count_reg + 1'b1;
        if (head_due && head_bound - elapsed < slack_reg) slack_reg <= head_bound - elapsed;
      end
      if (m_soft_valid && m_soft_ready && m_soft_last) begin
        soft_end_time[soft_end_count_reg[SLOT_W-1:0]] <= now_reg;
        soft_end_count_reg <= soft_end_count_reg + 1'b1;
      end
      if (drain) begin
        drained_time[drained_count_reg[SLOT_W-1:0]] <= now_reg;
        drained_count_reg                           <= drained_count_reg + 1'b1;
      end
    end
  end

  // Checks
  a_decision_after_lines :
  assert property (@(posedge clk) disable iff (!rst_n) stat_valid |-> head_loaded)
  else $error("engine stop: decision for a block whose lines are not all in");

  a_stop_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n) head_due |-> elapsed <= head_bound)
  else $error("engine stop: block %0d undecided %0d cycles after its start, bound %0d",
               head, elapsed, head_bound);

  a_stop_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) stat_valid |-> decode_time >= head_least)
  else $error("engine stop: block %0d decided %0d cycles after its lines, under one pass of %0d",
               head, decode_time, head_least);

  a_iters_in_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_valid |-> stat_iters >= 1 && stat_iters <= head_iter_limit)
  else $error("engine stop: block %0d ran %0d iterations, limit %0d", head, stat_iters,
               head_iter_limit);

  // From the load end, as the formal proof counts it
  wire [TIME_W-1:0] load_elapsed = now_reg - load_time_reg;

  a_stop_from_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      decoding_reg |-> load_elapsed <= load_bound[head_slot])
  else $error("engine stop: block %0d undecided %0d cycles after its load end, bound %0d",
               head, load_elapsed, load_bound[head_slot]);

  a_stop_from_load_least :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_valid |-> load_elapsed > stat_iters * edges[head_slot] + load_least[head_slot])
  else $error("engine stop: block %0d decided %0d cycles after its load end, under %0d passes",
               head, load_elapsed, stat_iters);

  a_blocks_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_count_reg - drained_count_reg <= SLOTS)
  else $error("engine stop: more than %0d blocks held", SLOTS);

  c_stop_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      stat_valid && head_iter_limit > 1 && stat_iters == head_iter_limit);

  // Least slack seen, for the bound's documentation
  final begin
    if (slack_reg != {TIME_W{1'b1}}) $display("engine stop: least slack %0d cycles", slack_reg);
  end

endmodule
