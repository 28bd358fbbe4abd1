// UL-SCH intake and transposition buffer
//
// Input groups are cut at block boundaries and written, rotated into place,
// into a ring of three halves that each hold one group of 16 modulation
// symbols in stream order. A half closes when it is full or its block ends,
// and the drain then reads it back one row at a time with a stride of Qm.
// The third half lets the intake spill into the next half while the drain is
// still reading the previous one.
`include "pud_defs.vh"

module pud_ulsch_rr_tbuf #(
    parameter LLR_LANES = 16,
    parameter CNT_W = $clog2(LLR_LANES + 1),
    parameter JOB_W = 12 + 2 * `PUD_C_W + 2 * `PUD_E_W,
    parameter HALVES = 3
) (
    input wire clk,
    input wire rst_n,

    // Job parameters
    input  wire             job_valid,
    output wire             job_ready,
    input  wire [JOB_W-1:0] job_data,

    // LLR groups
    input  wire                            s_llr_valid,
    output wire                            s_llr_ready,
    input  wire [LLR_LANES*`PUD_LLR_W-1:0] s_llr_data,
    input  wire [               CNT_W-1:0] s_llr_cnt,

    // Half status and metadata
    output wire [  HALVES-1:0] half_full,
    output wire [HALVES*5-1:0] half_nsym,
    output wire [  HALVES-1:0] half_block_first,
    output wire [  HALVES-1:0] half_block_last,
    output wire [  HALVES-1:0] half_esel,
    output wire [  HALVES-1:0] half_job_first,

    // Row read and release
    input  wire [              1:0] rd_half,
    input  wire [              4:0] rd_mode,
    input  wire [              2:0] rd_row,
    output wire [16*`PUD_LLR_W-1:0] rd_values,
    input  wire                     release_valid,
    input  wire [              1:0] release_half,

    output wire busy
);

  localparam LANES = 16;
  localparam HALF_SLOTS = 128;
  localparam SLOTS = HALVES * HALF_SLOTS;

  // Job fields
  wire [3:0] job_qm = job_data[3:0];
  wire [`PUD_C_W-1:0] job_c = job_data[4+:`PUD_C_W];
  wire [`PUD_E_W-1:0] job_e0 = job_data[4+`PUD_C_W+:`PUD_E_W];
  wire [`PUD_E_W-1:0] job_e1 = job_data[4+`PUD_C_W+`PUD_E_W+:`PUD_E_W];
  wire [`PUD_C_W-1:0] job_ce0 = job_data[4+`PUD_C_W+2*`PUD_E_W+:`PUD_C_W];
  wire [3:0] job_erow0_low = job_data[4+2*`PUD_C_W+2*`PUD_E_W+:4];
  wire [3:0] job_erow1_low = job_data[8+2*`PUD_C_W+2*`PUD_E_W+:4];

  reg job_active_reg;
  reg [3:0] qm_reg;
  reg [`PUD_C_W-1:0] c_reg;
  reg [`PUD_E_W-1:0] e0_reg;
  reg [`PUD_E_W-1:0] e1_reg;
  reg [`PUD_C_W-1:0] ce0_reg;
  reg [4:0] nlast0_reg;
  reg [4:0] nlast1_reg;
  reg [`PUD_C_W-1:0] block_reg;
  reg [`PUD_E_W-1:0] rem_reg;
  reg esel_reg;
  reg first_half_reg;
  reg job_first_reg;
  reg [1:0] cur_half_reg;
  reg [7:0] offset_reg;
  reg [CNT_W-1:0] lane_offset_reg;
  reg [3:0] rotate_reg;

  reg [HALVES-1:0] full_reg;
  reg [4:0] nsym_reg[0:HALVES-1];
  reg [HALVES-1:0] block_first_reg;
  reg [HALVES-1:0] block_last_reg;
  reg [HALVES-1:0] meta_esel_reg;
  reg [HALVES-1:0] job_first_meta_reg;

  reg [`PUD_LLR_W-1:0] store_reg[0:SLOTS-1];

  // Piece of the current group
  wire [7:0] available = {{(8 - CNT_W) {1'b0}}, s_llr_cnt} - {{(8 - CNT_W) {1'b0}}, lane_offset_reg};
  wire take_all = (rem_reg[`PUD_E_W-1:5] != 0) || (available[5:0] <= {1'b0, rem_reg[4:0]});
  wire [7:0] take = take_all ? available : rem_reg[7:0];
  wire [7:0] half_size = {qm_reg, 4'd0};
  wire [7:0] offset_sum = offset_reg + take;
  wire [1:0] next_half = (cur_half_reg == HALVES - 1) ? 2'd0 : cur_half_reg + 2'd1;
  wire [1:0] after_next_half = (next_half == HALVES - 1) ? 2'd0 : next_half + 2'd1;

  // Group count targets, from registers only, so the block end and the half
  // end compare the count against a sum taken before the count arrives. The
  // half end compares as integers because the offset stays below the half
  // size and a held group never has fewer LLRs than the lane offset.
  wire [7:0] count_wide = {{(8 - CNT_W) {1'b0}}, s_llr_cnt};
  wire [7:0] lane_offset_wide = {{(8 - CNT_W) {1'b0}}, lane_offset_reg};
  wire [7:0] rem_reach = rem_reg[7:0] + lane_offset_wide;
  wire [7:0] exact_reach = half_size - offset_reg + lane_offset_wide;
  wire rem_short = rem_reg[`PUD_E_W-1:8] == {(`PUD_E_W - 8) {1'b0}};
  wire end_all = rem_short && (count_wide == rem_reach);
  wire exact_all = count_wide == exact_reach;
  wire [7:0] part_sum = offset_reg + rem_reg[7:0];
  wire end_block = !take_all || end_all;
  wire exact = take_all ? exact_all : part_sum == half_size;
  wire straddle = take_all ? count_wide > exact_reach : part_sum > half_size;
  wire last_block = block_reg == c_reg - 1'b1;
  wire [4:0] nsym_last = esel_reg ? nlast1_reg : nlast0_reg;

  // Remainder after a piece that does not end the block. Such a piece takes
  // every available LLR, at most 16, so we subtract on the low five bits and
  // only pick the high part or its decrement, which keeps the 21-bit borrow
  // chain off the path from the group count.
  wire [5:0] rem_low_after = {1'b0, rem_reg[4:0]} - available[5:0];
  wire [`PUD_E_W-6:0] rem_high = rem_reg[`PUD_E_W-1:5];
  wire [`PUD_E_W-6:0] rem_high_less = rem_high - 1'b1;
  wire [`PUD_E_W-1:0] rem_after = {rem_low_after[5] ? rem_high_less : rem_high, rem_low_after[4:0]};

  // Ready depends on registers and the group count only. Near the end of a
  // half we ask for the next half as well, whether or not this piece spills.
  wire near_end = (offset_reg + 8'd16) > half_size;

  // The half index reaches 3 only from a power-up without reset. We read that
  // entry as full, because a read past the end of full_reg is x in simulation
  // and a free choice in synthesis, so netlist and RTL could not be proved equal.
  wire [3:0] full_index = {{(4 - HALVES) {1'b1}}, full_reg};
  wire fire = job_active_reg && s_llr_valid && !full_index[cur_half_reg] &&
      (!near_end || !full_index[next_half]);
  wire load = !job_active_reg && job_valid;

  // Offsets after this cycle
  wire [7:0] offset_next = !fire ? offset_reg : (straddle && !end_block) ?
      offset_sum - half_size : (straddle || exact || end_block) ? 8'd0 : offset_sum;
  wire [CNT_W-1:0] lane_offset_next = !fire ? lane_offset_reg : take_all ?
      {CNT_W{1'b0}} : lane_offset_reg + take[CNT_W-1:0];

  // Rotation amount, equal to offset_next - lane_offset_next modulo 16 but
  // chosen among values formed side by side. A piece that takes the rest of
  // the group advances it by the count. A partial piece always ends the block,
  // so the rest of the group starts at slot lane 0.
  wire [3:0] rotate_all = rotate_reg + count_wide[3:0];
  wire [3:0] rotate_part = 4'd0 - (lane_offset_wide[3:0] + rem_reg[3:0]);
  wire [3:0] rotate_next = !fire ? rotate_reg : !take_all ? rotate_part :
      (end_all || exact_all) ? 4'd0 : rotate_all;

  assign job_ready = rst_n && !job_active_reg;
  assign s_llr_ready = rst_n && fire && take_all;
  assign busy = job_active_reg || (|full_reg);

  assign half_full = full_reg;
  assign half_block_first = block_first_reg;
  assign half_block_last = block_last_reg;
  assign half_esel = meta_esel_reg;
  assign half_job_first = job_first_meta_reg;

  // Rotate the group so lane k lands on slot lane (offset + k) mod 16
  wire [LANES*`PUD_LLR_W-1:0] in_wide = {{((LANES - LLR_LANES) * `PUD_LLR_W) {1'b0}}, s_llr_data};
  wire [LANES*`PUD_LLR_W-1:0] rotated;
  wire [LANES-1:0] lane_active;

  // Chunk targets of the two parts of the piece
  wire [2:0] chunk_low = offset_reg[6:4];
  wire wrap_chunk = ({1'b0, chunk_low} + 4'd1) == qm_reg;
  wire [2:0] chunk_high = wrap_chunk ? 3'd0 : chunk_low + 3'd1;
  wire [1:0] half_high = wrap_chunk ? next_half : cur_half_reg;
  wire [SLOTS-1:0] slot_write;
  wire [LANES-1:0] low_part = {LANES{1'b1}} << offset_reg[3:0];

  genvar lane;
  genvar slot;
  genvar column;
  genvar meta;
  generate
    for (meta = 0; meta < HALVES; meta = meta + 1) begin : g_meta
      assign half_nsym[meta*5+:5] = nsym_reg[meta];
    end

    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam [3:0] LANE = lane;
      wire [3:0] source = LANE - rotate_reg;
      wire [3:0] relative = LANE - offset_reg[3:0];
      assign rotated[lane*`PUD_LLR_W+:`PUD_LLR_W] = in_wide[source*`PUD_LLR_W+:`PUD_LLR_W];
      assign lane_active[lane] = {4'd0, relative} < take;
    end

    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      localparam HALF = slot / HALF_SLOTS;
      localparam CHUNK = (slot / LANES) % 8;
      assign slot_write[slot] = fire && lane_active[slot%LANES] && (low_part[slot%LANES] ?
          ((cur_half_reg == HALF[1:0]) && (chunk_low == CHUNK[2:0])) :
          ((half_high == HALF[1:0]) && (chunk_high == CHUNK[2:0])));
    end

    // Row read with a stride of Qm, one small mux per order and half
    for (column = 0; column < LANES; column = column + 1) begin : g_column
      wire [`PUD_LLR_W-1:0] half_value[0:3];
      genvar half;
      for (half = 0; half < 4; half = half + 1) begin : g_half
        if (half < HALVES) begin : g_used
          localparam [8:0] START_1 = half * HALF_SLOTS + column;
          localparam [8:0] START_2 = half * HALF_SLOTS + 2 * column;
          localparam [8:0] START_4 = half * HALF_SLOTS + 4 * column;
          localparam [8:0] START_6 = half * HALF_SLOTS + 6 * column;
          localparam [8:0] START_8 = half * HALF_SLOTS + 8 * column;
          wire [`PUD_LLR_W-1:0] value_1 = store_reg[START_1];
          wire [`PUD_LLR_W-1:0] value_2 = store_reg[START_2+{8'd0, rd_row[0]}];
          wire [`PUD_LLR_W-1:0] value_4 = store_reg[START_4+{7'd0, rd_row[1:0]}];
          wire [`PUD_LLR_W-1:0] value_6 = store_reg[START_6+{6'd0, rd_row}];
          wire [`PUD_LLR_W-1:0] value_8 = store_reg[START_8+{6'd0, rd_row}];
          assign half_value[half] = ({`PUD_LLR_W{rd_mode[0]}} & value_1) |
              ({`PUD_LLR_W{rd_mode[1]}} & value_2) | ({`PUD_LLR_W{rd_mode[2]}} & value_4) |
              ({`PUD_LLR_W{rd_mode[3]}} & value_6) | ({`PUD_LLR_W{rd_mode[4]}} & value_8);
        end else begin : g_unused
          assign half_value[half] = {`PUD_LLR_W{1'b0}};
        end
      end
      assign rd_values[column*`PUD_LLR_W+:`PUD_LLR_W] = half_value[rd_half];
    end
  endgenerate

  integer entry;
  always @(posedge clk) begin
    for (entry = 0; entry < SLOTS; entry = entry + 1) begin
      if (slot_write[entry]) store_reg[entry] <= rotated[(entry%LANES)*`PUD_LLR_W+:`PUD_LLR_W];
    end
  end

  // Intake state
  integer half_index;
  always @(posedge clk) begin
    if (!rst_n) begin
      job_active_reg <= 1'b0;
      qm_reg <= 4'd0;
      c_reg <= {`PUD_C_W{1'b0}};
      e0_reg <= {`PUD_E_W{1'b0}};
      e1_reg <= {`PUD_E_W{1'b0}};
      ce0_reg <= {`PUD_C_W{1'b0}};
      nlast0_reg <= 5'd0;
      nlast1_reg <= 5'd0;
      block_reg <= {`PUD_C_W{1'b0}};
      rem_reg <= {`PUD_E_W{1'b0}};
      esel_reg <= 1'b0;
      first_half_reg <= 1'b0;
      job_first_reg <= 1'b0;
      cur_half_reg <= 2'd0;
      offset_reg <= 8'd0;
      lane_offset_reg <= {CNT_W{1'b0}};
      rotate_reg <= 4'd0;
      full_reg <= {HALVES{1'b0}};
      for (half_index = 0; half_index < HALVES; half_index = half_index + 1)
      nsym_reg[half_index] <= 5'd0;
      block_first_reg <= {HALVES{1'b0}};
      block_last_reg <= {HALVES{1'b0}};
      meta_esel_reg <= {HALVES{1'b0}};
      job_first_meta_reg <= {HALVES{1'b0}};
    end else begin
      if (release_valid) full_reg[release_half] <= 1'b0;
      rotate_reg <= rotate_next;
      offset_reg <= offset_next;
      lane_offset_reg <= lane_offset_next;

      if (load) begin
        job_active_reg <= 1'b1;
        qm_reg <= job_qm;
        c_reg <= job_c;
        e0_reg <= job_e0;
        e1_reg <= job_e1;
        ce0_reg <= job_ce0;
        nlast0_reg <= {1'b0, job_erow0_low - 4'd1} + 5'd1;
        nlast1_reg <= {1'b0, job_erow1_low - 4'd1} + 5'd1;
        block_reg <= {`PUD_C_W{1'b0}};
        esel_reg <= job_ce0 == {`PUD_C_W{1'b0}};
        rem_reg <= (job_ce0 == {`PUD_C_W{1'b0}}) ? job_e1 : job_e0;
        first_half_reg <= 1'b1;
        job_first_reg <= 1'b1;
      end

      if (fire) begin
        rem_reg <= rem_after;

        // Block end
        if (end_block) begin
          block_reg <= block_reg + 1'b1;
          esel_reg  <= (block_reg + 1'b1) >= ce0_reg;
          rem_reg   <= ((block_reg + 1'b1) >= ce0_reg) ? e1_reg : e0_reg;
          if (last_block) job_active_reg <= 1'b0;
        end

        // Half close
        if (straddle) begin
          full_reg[cur_half_reg] <= 1'b1;
          nsym_reg[cur_half_reg] <= 5'd16;
          block_first_reg[cur_half_reg] <= first_half_reg;
          block_last_reg[cur_half_reg] <= 1'b0;
          meta_esel_reg[cur_half_reg] <= esel_reg;
          job_first_meta_reg[cur_half_reg] <= job_first_reg;
          job_first_reg <= 1'b0;
          if (end_block) begin
            full_reg[next_half] <= 1'b1;
            nsym_reg[next_half] <= nsym_last;
            block_first_reg[next_half] <= 1'b0;
            block_last_reg[next_half] <= 1'b1;
            meta_esel_reg[next_half] <= esel_reg;
            job_first_meta_reg[next_half] <= 1'b0;
            cur_half_reg <= after_next_half;
            first_half_reg <= 1'b1;
          end else begin
            cur_half_reg   <= next_half;
            first_half_reg <= 1'b0;
          end
        end else if (exact || end_block) begin
          full_reg[cur_half_reg] <= 1'b1;
          nsym_reg[cur_half_reg] <= exact ? 5'd16 : nsym_last;
          block_first_reg[cur_half_reg] <= first_half_reg;
          block_last_reg[cur_half_reg] <= end_block;
          meta_esel_reg[cur_half_reg] <= esel_reg;
          job_first_meta_reg[cur_half_reg] <= job_first_reg;
          job_first_reg <= 1'b0;
          cur_half_reg <= next_half;
          first_half_reg <= end_block;
        end
      end
    end
  end

endmodule
