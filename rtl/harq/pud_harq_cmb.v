// HARQ combine: old plus new with saturation, one line per cycle
//
// Lines of the block at the combine pointer are taken from the rate recovery
// as soon as the old line is in the reorder buffer (or at once for a new
// transmission). The sum goes to the engine stream and to the write issue,
// which also gets one command per 16-line burst. A line only starts when
// every queue behind the pipeline has room for it. A 4-bit block reads each
// memory line twice, once per half, and its sums are compressed and packed
// two lines to one memory line before they go to the write issue. A parked
// block is combined and written back but not streamed, and a parked 4-bit
// block also writes its 8-bit sums to the park ring. Resumed lines from the
// reorder buffer join the engine stream in the order of the lord bits.
`include "pud_defs.vh"

module pud_harq_cmb #(
    parameter ADDR_W = 40,
    parameter NLINES_W = 10,
    parameter ID_W = 5,
    parameter BURST_W = 4,
    parameter LINE_LLRS = 32,
    parameter LINE_BYTES_W = 5,
    parameter LD_DEPTH = 4,
    parameter WQ_DEPTH = 40,
    parameter CMD_DEPTH = 4,
    parameter CP_DEPTH = 32,
    parameter SLOT_W = 4,
    parameter SLOTS = 16
) (
    input wire clk,
    input wire rst_n,
    input wire quiesce,

    // block at the combine pointer
    input  wire                cmb_valid,
    input  wire [  ADDR_W-1:0] cmb_addr,
    input  wire [NLINES_W-1:0] cmb_nlines,
    input  wire                cmb_combine,
    input  wire                cmb_harq4,
    input  wire [  SLOT_W-1:0] cmb_slot,
    output wire                cmb_advance,

    // park decisions and line order
    input  wire pbit_valid,
    input  wire pbit_park,
    output wire pbit_pop,
    input  wire lord_valid,
    input  wire lord_resume,
    output wire lord_pop,

    // block starts, pins and the park ring
    output wire                start,
    output wire                start_park,
    output wire                park_copy_start,
    input  wire                ring_full,
    input  wire [  ADDR_W-1:0] ring_addr,
    output wire                pin_valid,
    output wire [  SLOT_W-1:0] pin_slot,
    output wire [  ADDR_W-1:0] pin_addr,
    output wire [NLINES_W-1:0] pin_nlines,
    output wire [  ADDR_W-1:0] pin_query_addr,
    output wire [  SLOT_W-1:0] pin_query_slot,
    input  wire [   SLOTS-1:0] pin_mask,

    // new values
    input  wire                   s_cbl_valid,
    output wire                   s_cbl_ready,
    input  wire [LINE_LLRS*8-1:0] s_cbl_data,
    input  wire                   s_cbl_touched,
    // The block length comes from the record; the checker compares last with it
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                   s_cbl_last,
    /* verilator lint_on UNUSEDSIGNAL */

    // reorder buffer
    output wire [       ID_W-1:0] line_id,
    output wire [    BURST_W-1:0] line_beat,
    output wire [       ID_W-1:0] ram_id,
    output wire [    BURST_W-1:0] ram_beat,
    input  wire                   line_ready,
    input  wire                   line_slot_busy,
    input  wire                   line_error,
    output wire                   line_read,
    input  wire [LINE_LLRS*8-1:0] line_data,
    output wire                   free,
    input  wire                   id_restart,
    input  wire                   id_wrap,

    // resumed lines
    input  wire res_step,
    input  wire res_read,
    input  wire res_last,
    output wire ld_room,

    // combined lines to the engines
    output wire                   m_ld_valid,
    input  wire                   m_ld_ready,
    output wire [LINE_LLRS*8-1:0] m_ld_data,
    output wire                   m_ld_last,

    // write issue
    output wire                   wl_push,
    output wire [LINE_LLRS*8-1:0] wl_data,
    output wire [            1:0] wl_strobe,
    input  wire                   wl_free,
    output wire                   cmd_push,
    output wire [     ADDR_W-1:0] cmd_addr,
    output wire [      BURST_W:0] cmd_beats,
    output wire                   cmd_drop,
    output wire                   cmd_block_last,
    output wire                   cmd_error,
    output wire                   cmd_copy,
    output wire [      SLOTS-1:0] cmd_pins,
    input  wire                   cmd_free,
    output wire                   cp_push,
    output wire [LINE_LLRS*8-1:0] cp_data,
    input  wire                   cp_free,

    output wire busy
);

  localparam LINE_W = LINE_LLRS * 8;
  localparam [BURST_W-1:0] BEAT_LAST = {BURST_W{1'b1}};
  localparam LD_LEVEL_W = $clog2(LD_DEPTH + 1);
  localparam WQ_LEVEL_W = $clog2(WQ_DEPTH + 1);
  localparam CMD_LEVEL_W = $clog2(CMD_DEPTH + 1);
  localparam CP_LEVEL_W = $clog2(CP_DEPTH + 1);
  localparam [CP_LEVEL_W-1:0] CP_FULL = CP_DEPTH;
  localparam [ID_W-1:0] HALF_LAST = {1'b0, {(ID_W - 1) {1'b1}}};
  localparam [LD_LEVEL_W-1:0] LD_FULL = LD_DEPTH;
  localparam [WQ_LEVEL_W-1:0] WQ_FULL = WQ_DEPTH;
  localparam [CMD_LEVEL_W-1:0] CMD_FULL = CMD_DEPTH;
  localparam signed [8:0] VALUE_MAX = 9'sd127;
  localparam signed [8:0] VALUE_MIN = -9'sd127;
  localparam [7:0] BLOCK_END = 8'h80;
  localparam CODE_W = 4;
  localparam CODES_W = LINE_LLRS * CODE_W;

  // Companding levels, and the decision points halfway between them
  localparam [6:0] LEVEL1 = `PUD_H4_LEVEL1;
  localparam [6:0] LEVEL2 = `PUD_H4_LEVEL2;
  localparam [6:0] LEVEL3 = `PUD_H4_LEVEL3;
  localparam [6:0] LEVEL4 = `PUD_H4_LEVEL4;
  localparam [6:0] LEVEL5 = `PUD_H4_LEVEL5;
  localparam [6:0] LEVEL6 = `PUD_H4_LEVEL6;
  localparam [6:0] LEVEL7 = `PUD_H4_LEVEL7;
  localparam [7:0] SPLIT1 = {1'b0, LEVEL1};
  localparam [7:0] SPLIT2 = LEVEL1 + LEVEL2;
  localparam [7:0] SPLIT3 = LEVEL2 + LEVEL3;
  localparam [7:0] SPLIT4 = LEVEL3 + LEVEL4;
  localparam [7:0] SPLIT5 = LEVEL4 + LEVEL5;
  localparam [7:0] SPLIT6 = LEVEL5 + LEVEL6;
  localparam [7:0] SPLIT7 = LEVEL6 + LEVEL7;

  reg [NLINES_W-1:0] line_reg;
  reg [ID_W-1:0] id_reg;
  reg park_reg;
  reg [ADDR_W-1:0] copy_base_reg;

  // The reorder buffer's RAM is addressed from copies of the ID and position,
  // so its macro pins do not load the registers that the line start waits on
  (* keep *) reg [ID_W-1:0] ram_id_reg;
  (* keep *) reg [BURST_W:0] ram_line_reg;

  reg c1_valid_reg;
  reg c1_harq4_reg;
  reg c1_upper_reg;
  reg [LINE_W-1:0] c1_new_reg;
  reg [LINE_LLRS-1:0] c1_end_reg;
  reg c1_strobe_reg;
  reg c1_combine_reg;
  reg c1_block_last_reg;
  reg c1_burst_end_reg;
  reg c1_error_reg;
  reg [ADDR_W-1:0] c1_addr_reg;
  reg [BURST_W:0] c1_beats_reg;
  reg c1_stream_reg;
  reg c1_copy_reg;
  reg c1_copy_end_reg;
  reg [ADDR_W-1:0] c1_copy_addr_reg;
  reg [BURST_W:0] c1_copy_beats_reg;
  reg [SLOT_W-1:0] c1_slot_reg;

  reg c2_valid_reg;
  reg c2_harq4_reg;
  reg c2_upper_reg;
  reg [LINE_W-1:0] c2_data_reg;
  reg c2_strobe_reg;
  reg c2_block_last_reg;
  reg c2_burst_end_reg;
  reg c2_error_reg;
  reg [ADDR_W-1:0] c2_addr_reg;
  reg [BURST_W:0] c2_beats_reg;
  reg c2_stream_reg;
  reg c2_copy_reg;
  reg c2_copy_end_reg;
  reg [ADDR_W-1:0] c2_copy_addr_reg;
  reg [BURST_W:0] c2_copy_beats_reg;
  reg [SLOT_W-1:0] c2_slot_reg;
  reg burst_any_reg;
  reg [CODES_W-1:0] lower_codes_reg;
  reg lower_strobe_reg;

  reg copy_cmd_valid_reg;
  reg [ADDR_W-1:0] copy_cmd_addr_reg;
  reg [BURST_W:0] copy_cmd_beats_reg;
  reg copy_cmd_last_reg;

  reg r1_valid_reg;
  reg r1_zero_reg;
  reg r1_last_reg;
  reg r2_valid_reg;
  reg r2_last_reg;
  reg [LINE_W-1:0] r2_data_reg;

  reg pin_valid_reg;
  reg [SLOT_W-1:0] pin_slot_reg;
  reg [ADDR_W-1:0] pin_addr_reg;
  reg [NLINES_W-1:0] pin_nlines_reg;

  wire [LD_LEVEL_W-1:0] ld_level_unused;
  reg [LD_LEVEL_W-1:0] ld_credit_reg;
  reg [WQ_LEVEL_W-1:0] wl_credit_reg;
  reg [CMD_LEVEL_W-1:0] cmd_credit_reg;
  reg [CP_LEVEL_W-1:0] cp_credit_reg;

  // Position in the block; a 4-bit block's memory line holds two lines
  wire upper = cmb_harq4 && line_reg[0];
  wire [NLINES_W-1:0] memory_line = cmb_harq4 ? (line_reg >> 1) : line_reg;
  wire [BURST_W-1:0] beat = memory_line[BURST_W-1:0];
  wire block_last = (line_reg == cmb_nlines - 1'b1);
  wire burst_end = ((beat == BEAT_LAST) && (upper || !cmb_harq4)) || block_last;

  // Park decision of the block. Its first line waits for the pbit, and the
  // decision is kept for the rest of the block.
  wire first = (line_reg == {NLINES_W{1'b0}});
  wire park = first ? pbit_park : park_reg;
  wire decided = !first || pbit_valid;
  wire copy = park && cmb_harq4;
  wire copy_end = copy && ((line_reg[BURST_W-1:0] == BEAT_LAST) || block_last);

  // Room behind the pipeline, as credits taken when a line starts
  wire ld_free_credit = (ld_credit_reg != {LD_LEVEL_W{1'b0}});
  wire wl_room = (wl_credit_reg != {WQ_LEVEL_W{1'b0}});
  wire cmd_room = copy ? (cmd_credit_reg > {{(CMD_LEVEL_W - 1) {1'b0}}, 1'b1}) :
      (cmd_credit_reg != {CMD_LEVEL_W{1'b0}});
  wire cp_room = !copy || (cp_credit_reg != {CP_LEVEL_W{1'b0}});

  // A streamed block goes to m_ld only in its turn of the lord bits
  wire ld_ok = park || (ld_free_credit && lord_valid && !lord_resume);

  // A parked 4-bit block waits at its first line for a free park ring slot
  wire ring_ok = !(first && copy && ring_full);

  // A copy burst command goes out one cycle after its stage, so the line after
  // it waits a cycle to keep the command port free
  wire copy_gap = c1_valid_reg && c1_copy_end_reg;

  // A quiesce stops the prefetch, so a burst whose AR was never raised has no
  // slot and is combined with old = 0. Issued bursts are exactly the busy
  // slots from id_reg on, because slots are allocated and used in rotation.
  wire burst_read = cmb_combine && (line_slot_busy || !quiesce);
  wire old_ready = !burst_read || line_ready;

  // The resume stream has the reorder buffer's read port first
  wire port_ok = !(burst_read && res_read);
  wire fire = s_cbl_valid && cmb_valid && old_ready && ld_ok && wl_room && cmd_room &&
      decided && cp_room && ring_ok && !copy_gap && port_ok;

  assign s_cbl_ready = fire;
  assign cmb_advance = fire && block_last;
  assign line_id = id_reg;
  assign line_beat = beat;
  assign ram_id = ram_id_reg;
  assign ram_beat = cmb_harq4 ? ram_line_reg[BURST_W:1] : ram_line_reg[BURST_W-1:0];
  assign line_read = fire && burst_read;
  assign free = fire && burst_read && burst_end;
  assign busy = c1_valid_reg || c2_valid_reg || (line_reg != {NLINES_W{1'b0}}) || copy_cmd_valid_reg ||
      r1_valid_reg || r2_valid_reg;

  assign pbit_pop = fire && first;
  assign lord_pop = fire && !park && block_last;
  assign start = fire && first;
  assign start_park = pbit_park;
  assign park_copy_start = fire && first && copy;
  assign ld_room = ld_free_credit;

  wire ld_free = m_ld_valid && m_ld_ready;
  wire ld_take = (fire && !park) || res_step;
  wire cp_take = fire && copy;

  // Every line takes a line queue credit when it starts, so the late block end
  // stays off the credit path. A 4-bit lower half that is not pushed gives its
  // credit back from stage 2.
  wire wl_spare = c2_valid_reg && !wl_push;

  // Every count's neighbours are formed from registers before the start and
  // the queue pops are known, and those late nets only pick one at the
  // register. The sums and the start are kept, or synthesis folds the late
  // nets back into the adders as carries.
  (* keep *)
  wire fire_credit = s_cbl_valid && cmb_valid && old_ready && ld_ok && wl_room && cmd_room &&
      decided && cp_room && ring_ok && !copy_gap && port_ok;

  (* keep *) wire [LD_LEVEL_W-1:0] ld_credit_up = ld_credit_reg + 1'b1;
  (* keep *) wire [LD_LEVEL_W-1:0] ld_credit_down = ld_credit_reg - 1'b1;
  (* keep *) wire [WQ_LEVEL_W-1:0] wl_credit_base = wl_credit_reg + {{(WQ_LEVEL_W - 1) {1'b0}}, wl_spare};
  (* keep *) wire [WQ_LEVEL_W-1:0] wl_credit_up = wl_credit_base + 1'b1;
  (* keep *) wire [WQ_LEVEL_W-1:0] wl_credit_down = wl_credit_base - 1'b1;
  (* keep *) wire [CMD_LEVEL_W-1:0] cmd_credit_up = cmd_credit_reg + 1'b1;
  (* keep *) wire [CMD_LEVEL_W-1:0] cmd_credit_down = cmd_credit_reg - 1'b1;
  (* keep *) wire [CMD_LEVEL_W-1:0] cmd_credit_down2 = cmd_credit_reg - 2'd2;
  (* keep *) wire [CP_LEVEL_W-1:0] cp_credit_up = cp_credit_reg + 1'b1;
  (* keep *) wire [CP_LEVEL_W-1:0] cp_credit_down = cp_credit_reg - 1'b1;

  // A line takes one command credit per burst end and one per copy burst end
  wire cmd_take_one = fire_credit && (burst_end != copy_end);
  wire cmd_take_two = fire_credit && burst_end && copy_end;

  always @(posedge clk) begin
    if (!rst_n) begin
      ld_credit_reg  <= LD_FULL;
      wl_credit_reg  <= WQ_FULL;
      cmd_credit_reg <= CMD_FULL;
      cp_credit_reg  <= CP_FULL;
    end else begin
      case ({
        ld_free, ld_take
      })
        2'b10:   ld_credit_reg <= ld_credit_up;
        2'b01:   ld_credit_reg <= ld_credit_down;
        default: ld_credit_reg <= ld_credit_reg;
      endcase
      case ({
        wl_free, fire_credit
      })
        2'b10:   wl_credit_reg <= wl_credit_up;
        2'b01:   wl_credit_reg <= wl_credit_down;
        default: wl_credit_reg <= wl_credit_base;
      endcase
      case ({
        cmd_free, cmd_take_two, cmd_take_one
      })
        3'b100:  cmd_credit_reg <= cmd_credit_up;
        3'b001:  cmd_credit_reg <= cmd_credit_down;
        3'b010:  cmd_credit_reg <= cmd_credit_down2;
        3'b110:  cmd_credit_reg <= cmd_credit_down;
        default: cmd_credit_reg <= cmd_credit_reg;
      endcase
      case ({
        cp_free, cp_take
      })
        2'b10:   cp_credit_reg <= cp_credit_up;
        2'b01:   cp_credit_reg <= cp_credit_down;
        default: cp_credit_reg <= cp_credit_reg;
      endcase
    end
  end

  // Position counters; after the last lower ID the rotation may wrap early
  wire [ID_W-1:0] id_next = (id_wrap && (id_reg == HALF_LAST)) ? {ID_W{1'b0}} : id_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      line_reg     <= {NLINES_W{1'b0}};
      id_reg       <= {ID_W{1'b0}};
      ram_line_reg <= {(BURST_W + 1) {1'b0}};
      ram_id_reg   <= {ID_W{1'b0}};
      park_reg     <= 1'b0;
    end else begin
      if (fire) begin
        line_reg     <= block_last ? {NLINES_W{1'b0}} : line_reg + 1'b1;
        ram_line_reg <= block_last ? {(BURST_W + 1) {1'b0}} : ram_line_reg + 1'b1;
        if (first) park_reg <= pbit_park;
      end
      if (id_restart) begin
        id_reg     <= {ID_W{1'b0}};
        ram_id_reg <= {ID_W{1'b0}};
      end else if (free) begin
        id_reg     <= id_next;
        ram_id_reg <= id_next;
      end
    end
  end

  // Park ring slot of a parked 4-bit block
  always @(posedge clk) begin
    if (park_copy_start) copy_base_reg <= ring_addr;
  end

  // Pin of a parked 8-bit block, from its first line
  always @(posedge clk) begin
    if (!rst_n) pin_valid_reg <= 1'b0;
    else pin_valid_reg <= fire && first && pbit_park && !cmb_harq4;
  end

  always @(posedge clk) begin
    pin_slot_reg   <= cmb_slot;
    pin_addr_reg   <= cmb_addr;
    pin_nlines_reg <= cmb_nlines;
  end

  assign pin_valid  = pin_valid_reg;
  assign pin_slot   = pin_slot_reg;
  assign pin_addr   = pin_addr_reg;
  assign pin_nlines = pin_nlines_reg;

  // Stage 1: the old line comes out of the reorder buffer
  wire [ADDR_W-1:0] burst_offset = {
    {(ADDR_W - NLINES_W - LINE_BYTES_W) {1'b0}},
    memory_line[NLINES_W-1:BURST_W],
    {(BURST_W + LINE_BYTES_W) {1'b0}}
  };
  wire [ADDR_W-1:0] copy_offset = {
    {(ADDR_W - NLINES_W - LINE_BYTES_W) {1'b0}},
    line_reg[NLINES_W-1:BURST_W],
    {(BURST_W + LINE_BYTES_W) {1'b0}}
  };
  // The first line of a park copy has no offset, so the ring address skips
  // the add and the line compare only selects the result.
  wire [ADDR_W-1:0] copy_next_addr = copy_base_reg + copy_offset;

  always @(posedge clk) begin
    if (!rst_n) c1_valid_reg <= 1'b0;
    else c1_valid_reg <= fire;
  end

  // Values past the block end arrive as -128 and are written as 0, whatever
  // the old line holds, because a region may last have held a longer block.
  reg [LINE_LLRS-1:0] block_end;
  integer end_lane;
  always @(*) begin
    for (end_lane = 0; end_lane < LINE_LLRS; end_lane = end_lane + 1) begin
      block_end[end_lane] = (s_cbl_data[end_lane*8+:8] == BLOCK_END);
    end
  end

  // The stage 1 fields load whenever a line is offered, because an enable of
  // fire would hang some 300 loads on the reorder buffer lookup. They are
  // only used when c1_valid_reg is set, and then fire loaded them.
  always @(posedge clk) begin
    if (s_cbl_valid) begin
      c1_new_reg        <= s_cbl_data;
      c1_harq4_reg      <= cmb_harq4;
      c1_upper_reg      <= upper;
      c1_end_reg        <= block_end;
      c1_strobe_reg     <= s_cbl_touched || !cmb_combine;
      c1_combine_reg    <= burst_read;
      c1_block_last_reg <= block_last;
      c1_burst_end_reg  <= burst_end;
      c1_error_reg      <= burst_read && line_error;
      c1_addr_reg       <= cmb_addr + burst_offset;
      c1_beats_reg      <= {1'b0, beat} + 1'b1;
      c1_stream_reg     <= !park;
      c1_copy_reg       <= copy;
      c1_copy_addr_reg  <= first ? ring_addr : copy_next_addr;
      c1_copy_beats_reg <= {1'b0, line_reg[BURST_W-1:0]} + 1'b1;
      c1_slot_reg       <= cmb_slot;
      c1_copy_end_reg   <= copy_end;
    end
  end

  // Old values of a 4-bit line: the half that this line uses, expanded to
  // its levels. A negative zero reads as 0.
  wire [CODES_W-1:0] old_codes = c1_upper_reg ? line_data[LINE_W-1:CODES_W] : line_data[CODES_W-1:0];
  reg [LINE_W-1:0] old_line;
  reg [6:0] old_level;
  reg [3:0] old_code;
  integer old_lane;
  always @(*) begin
    for (old_lane = 0; old_lane < LINE_LLRS; old_lane = old_lane + 1) begin
      old_code = old_codes[old_lane*CODE_W+:CODE_W];
      case (old_code[2:0])
        3'd1: old_level = LEVEL1;
        3'd2: old_level = LEVEL2;
        3'd3: old_level = LEVEL3;
        3'd4: old_level = LEVEL4;
        3'd5: old_level = LEVEL5;
        3'd6: old_level = LEVEL6;
        3'd7: old_level = LEVEL7;
        default: old_level = 7'd0;
      endcase
      if (c1_harq4_reg) begin
        old_line[old_lane*8+:8] = old_code[3] ? (8'd0 - {1'b0, old_level}) : {1'b0, old_level};
      end else begin
        old_line[old_lane*8+:8] = line_data[old_lane*8+:8];
      end
    end
  end

  // Saturating add per value
  reg [LINE_W-1:0] sum;
  reg signed [8:0] total;
  integer lane;
  always @(*) begin
    for (lane = 0; lane < LINE_LLRS; lane = lane + 1) begin
      total = $signed({c1_new_reg[lane*8+7], c1_new_reg[lane*8+:8]});
      if (c1_combine_reg) begin
        total = total + $signed({old_line[lane*8+7], old_line[lane*8+:8]});
      end
      if (total > VALUE_MAX) total = VALUE_MAX;
      else if (total < VALUE_MIN) total = VALUE_MIN;
      sum[lane*8+:8] = c1_end_reg[lane] ? 8'd0 : total[7:0];
    end
  end

  // Stage 2: one combined line for the engines and the write issue
  always @(posedge clk) begin
    if (!rst_n) begin
      c2_valid_reg  <= 1'b0;
      burst_any_reg <= 1'b0;
    end else begin
      c2_valid_reg <= c1_valid_reg;
      if (c2_valid_reg) burst_any_reg <= c2_burst_end_reg ? 1'b0 : (burst_any_reg || c2_strobe_reg);
    end
  end

  // Compression of the sum: nearest level, ties toward the smaller magnitude,
  // the sign only on a code above 0
  reg [CODES_W-1:0] codes;
  reg [7:0] magnitude;
  reg [2:0] index;
  integer code_lane;
  always @(*) begin
    for (code_lane = 0; code_lane < LINE_LLRS; code_lane = code_lane + 1) begin
      magnitude = c2_data_reg[code_lane*8+7] ? (8'd0 - c2_data_reg[code_lane*8+:8]) :
          c2_data_reg[code_lane*8+:8];
      index = {2'd0, {magnitude, 1'b0} > {1'b0, SPLIT1}} + {2'd0, {magnitude, 1'b0} > {1'b0, SPLIT2}} +
          {2'd0, {magnitude, 1'b0} > {1'b0, SPLIT3}} + {2'd0, {magnitude, 1'b0} > {1'b0, SPLIT4}} +
          {2'd0, {magnitude, 1'b0} > {1'b0, SPLIT5}} + {2'd0, {magnitude, 1'b0} > {1'b0, SPLIT6}} +
          {2'd0, {magnitude, 1'b0} > {1'b0, SPLIT7}};
      codes[code_lane*CODE_W+:CODE_W] = {c2_data_reg[code_lane*8+7] && (index != 3'd0), index};
    end
  end

  // The lower half waits here for the upper one. A block that ends on a lower
  // half writes its upper half as zeros, with the strobes of the lower half.
  always @(posedge clk) begin
    if (c2_valid_reg && c2_harq4_reg && !c2_upper_reg) begin
      lower_codes_reg  <= codes;
      lower_strobe_reg <= c2_strobe_reg;
    end
  end

  wire [LINE_W-1:0] packed_line = c2_upper_reg ? {codes, lower_codes_reg} : {{CODES_W{1'b0}}, codes};
  wire [1:0] packed_strobe = c2_upper_reg ? {c2_strobe_reg, lower_strobe_reg} : {2{c2_strobe_reg}};

  always @(posedge clk) begin
    if (c1_valid_reg) begin
      c2_data_reg       <= sum;
      c2_harq4_reg      <= c1_harq4_reg;
      c2_upper_reg      <= c1_upper_reg;
      c2_strobe_reg     <= c1_strobe_reg;
      c2_block_last_reg <= c1_block_last_reg;
      c2_burst_end_reg  <= c1_burst_end_reg;
      c2_error_reg      <= c1_error_reg;
      c2_addr_reg       <= c1_addr_reg;
      c2_beats_reg      <= c1_beats_reg;
      c2_stream_reg     <= c1_stream_reg;
      c2_copy_reg       <= c1_copy_reg;
      c2_copy_end_reg   <= c1_copy_end_reg;
      c2_copy_addr_reg  <= c1_copy_addr_reg;
      c2_copy_beats_reg <= c1_copy_beats_reg;
      c2_slot_reg       <= c1_slot_reg;
    end
  end

  // Park ring copy: every 8-bit sum of a parked 4-bit block, in bursts of 16
  // lines whose commands follow their stage by one cycle
  always @(posedge clk) begin
    if (!rst_n) copy_cmd_valid_reg <= 1'b0;
    else copy_cmd_valid_reg <= c2_valid_reg && c2_copy_end_reg;
  end

  always @(posedge clk) begin
    if (c2_valid_reg) begin
      copy_cmd_addr_reg  <= c2_copy_addr_reg;
      copy_cmd_beats_reg <= c2_copy_beats_reg;
      copy_cmd_last_reg  <= c2_block_last_reg;
    end
  end

  assign cp_push = c2_valid_reg && c2_copy_reg;
  assign cp_data = c2_data_reg;

  // Younger writes wait for the pins that their burst overlaps
  assign pin_query_addr = c2_addr_reg;
  assign pin_query_slot = c2_slot_reg;

  wire region_cmd = c2_valid_reg && c2_burst_end_reg;
  assign wl_push = c2_valid_reg && (!c2_harq4_reg || c2_upper_reg || c2_block_last_reg);
  assign wl_data = c2_harq4_reg ? packed_line : c2_data_reg;
  assign wl_strobe = c2_harq4_reg ? packed_strobe : {2{c2_strobe_reg}};
  assign cmd_push = region_cmd || copy_cmd_valid_reg;
  assign cmd_addr = copy_cmd_valid_reg ? copy_cmd_addr_reg : c2_addr_reg;
  assign cmd_beats = copy_cmd_valid_reg ? copy_cmd_beats_reg : c2_beats_reg;
  assign cmd_drop = !copy_cmd_valid_reg && !(burst_any_reg || c2_strobe_reg);
  assign cmd_block_last = copy_cmd_valid_reg ? copy_cmd_last_reg : (c2_block_last_reg && !c2_copy_reg);
  assign cmd_error = !copy_cmd_valid_reg && c2_error_reg;
  assign cmd_copy = copy_cmd_valid_reg;
  assign cmd_pins = copy_cmd_valid_reg ? {SLOTS{1'b0}} : pin_mask;

  // Resumed lines take the same two stages as combined ones, so the two kinds
  // meet the engine queue in the order they started
  always @(posedge clk) begin
    if (!rst_n) begin
      r1_valid_reg <= 1'b0;
      r2_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= res_step;
      r2_valid_reg <= r1_valid_reg;
    end
  end

  always @(posedge clk) begin
    r1_zero_reg <= !res_read;
    r1_last_reg <= res_last;
    if (r1_valid_reg) begin
      r2_data_reg <= r1_zero_reg ? {LINE_W{1'b0}} : line_data;
      r2_last_reg <= r1_last_reg;
    end
  end

  // Engine stream
  wire ld_ready_unused;
  wire ld_push = (c2_valid_reg && c2_stream_reg) || r2_valid_reg;
  wire [LINE_W:0] ld_line = r2_valid_reg ? {r2_last_reg, r2_data_reg} : {c2_block_last_reg, c2_data_reg};

  pud_fifo #(
      .WIDTH(LINE_W + 1),
      .DEPTH(LD_DEPTH)
  ) u_ld_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(ld_push),
      .s_ready(ld_ready_unused),
      .s_data (ld_line),
      .m_valid(m_ld_valid),
      .m_ready(m_ld_ready),
      .m_data ({m_ld_last, m_ld_data}),
      .level  (ld_level_unused)
  );

endmodule
