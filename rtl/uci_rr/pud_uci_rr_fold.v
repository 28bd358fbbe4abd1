// Small-block and Reed-Muller fold of one UCI class
//
// We fold LLR n of the job onto position n mod Q as it arrives (Q = Qm or 3 Qm
// for 1 or 2 bits, 32 for Reed-Muller) into exact 29-bit sums. The position of
// each lane comes from constant tables chosen by the job's Qm, so no divider
// is needed. The saturated packet goes into a two-entry result queue.
`include "pud_defs.vh"

// The FIFO status outputs that we do not need are left open.
// verilator lint_off PINCONNECTEMPTY

module pud_uci_rr_fold #(
    parameter LLR_LANES = 16,
    parameter UCI_LANES = 32,
    parameter CNT_W = $clog2(LLR_LANES + 1)
) (
    input  wire                            clk,
    input  wire                            rst_n,
    // Job start
    input  wire                            start,
    input  wire                            start_rm,
    input  wire                            start_two_bits,
    input  wire [                     3:0] start_qm,
    input  wire [          `PUD_TAG_W-1:0] start_tag,
    input  wire [         `PUD_SLOT_W-1:0] start_slot,
    output wire                            busy,
    output wire                            credit,
    // Class stream, valid only while the job is open
    input  wire                            s_valid,
    output wire                            s_ready,
    input  wire [LLR_LANES*`PUD_LLR_W-1:0] s_data,
    input  wire [           LLR_LANES-1:0] s_scr,
    input  wire [               CNT_W-1:0] s_cnt,
    input  wire                            s_last,
    output wire                            job_in_done,
    // Result packets
    output wire                            m_valid,
    input  wire                            m_ready,
    output wire [UCI_LANES*`PUD_LLR_W-1:0] m_data,
    output wire [                     5:0] m_count,
    output wire [          `PUD_TAG_W-1:0] m_tag,
    output wire [         `PUD_SLOT_W-1:0] m_slot
);

  localparam ACC_W = 29;
  localparam SUM_W = 13;
  localparam TAB_N = 64;
  localparam POS_W = 5;
  localparam POS_N = 1 << POS_W;
  localparam POS_COPIES = 4;
  localparam CODE_N = POS_N + LLR_LANES;
  localparam CODE_C0 = 2'd0;
  localparam CODE_C1 = 2'd1;
  localparam CODE_C2 = 2'd2;
  localparam CODE_X = 2'd3;
  localparam LANE_W = (LLR_LANES > 1) ? $clog2(LLR_LANES) : 1;
  localparam RES_W = UCI_LANES * `PUD_LLR_W + 6 + `PUD_TAG_W + `PUD_SLOT_W;

  // Position tables
  function [TAB_N*2-1:0] code_table;
    input integer two_bits;
    input integer qm;
    integer v;
    integer p;
    integer q;
    integer r;
    reg [1:0] code;
    begin
      code_table = {TAB_N * 2{1'b0}};
      for (v = 0; v < TAB_N; v = v + 1) begin
        if (two_bits != 0) begin
          p = v % (3 * qm);
          q = p % qm;
          r = p / qm;
          if (qm == 1) code = p[1:0];
          else if (q == 0) code = (r == 0) ? CODE_C0 : (r == 1) ? CODE_C2 : CODE_C1;
          else if (q == 1) code = (r == 0) ? CODE_C1 : (r == 1) ? CODE_C0 : CODE_C2;
          else code = CODE_X;
        end else begin
          p = v % qm;
          code = (p == 0) ? CODE_C0 : (p == 1) ? CODE_C1 : CODE_X;
        end
        code_table[v*2+:2] = code;
      end
    end
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function [TAB_N*POS_W-1:0] mod_table;
    input integer period;
    integer v;
    integer p;
    begin
      for (v = 0; v < TAB_N; v = v + 1) begin
        p = v % period;
        mod_table[v*POS_W+:POS_W] = p[POS_W-1:0];
      end
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  localparam [TAB_N*2-1:0] CODES_1B_Q1 = code_table(0, 1);
  localparam [TAB_N*2-1:0] CODES_1B_Q2 = code_table(0, 2);
  localparam [TAB_N*2-1:0] CODES_1B_Q4 = code_table(0, 4);
  localparam [TAB_N*2-1:0] CODES_1B_Q6 = code_table(0, 6);
  localparam [TAB_N*2-1:0] CODES_1B_Q8 = code_table(0, 8);
  localparam [TAB_N*2-1:0] CODES_2B_Q1 = code_table(1, 1);
  localparam [TAB_N*2-1:0] CODES_2B_Q2 = code_table(1, 2);
  localparam [TAB_N*2-1:0] CODES_2B_Q4 = code_table(1, 4);
  localparam [TAB_N*2-1:0] CODES_2B_Q6 = code_table(1, 6);
  localparam [TAB_N*2-1:0] CODES_2B_Q8 = code_table(1, 8);
  localparam [TAB_N*POS_W-1:0] MOD_1 = mod_table(1);
  localparam [TAB_N*POS_W-1:0] MOD_2 = mod_table(2);
  localparam [TAB_N*POS_W-1:0] MOD_3 = mod_table(3);
  localparam [TAB_N*POS_W-1:0] MOD_4 = mod_table(4);
  localparam [TAB_N*POS_W-1:0] MOD_6 = mod_table(6);
  localparam [TAB_N*POS_W-1:0] MOD_8 = mod_table(8);
  localparam [TAB_N*POS_W-1:0] MOD_12 = mod_table(12);
  localparam [TAB_N*POS_W-1:0] MOD_18 = mod_table(18);
  localparam [TAB_N*POS_W-1:0] MOD_24 = mod_table(24);

  // Job state
  reg                   open_reg;
  reg                   rm_reg;
  reg                   two_bits_reg;
  reg [            3:0] qm_reg;
  reg [      POS_W-1:0] pos_reg;
  reg                   scr_prev_reg;
  reg [ `PUD_TAG_W-1:0] tag_reg;
  reg [`PUD_SLOT_W-1:0] slot_reg;
  reg [            1:0] pending_reg;

  reg [   CODE_N*2-1:0] codes_reg;
  reg [TAB_N*POS_W-1:0] mods;

  always @(*) begin
    mods = MOD_1;
    if (rm_reg) begin
      mods = MOD_1;
    end else if (two_bits_reg) begin
      case (qm_reg)
        4'd2: mods = MOD_6;
        4'd4: mods = MOD_12;
        4'd6: mods = MOD_18;
        4'd8: mods = MOD_24;
        default: mods = MOD_3;
      endcase
    end else begin
      case (qm_reg)
        4'd2: mods = MOD_2;
        4'd4: mods = MOD_4;
        4'd6: mods = MOD_6;
        4'd8: mods = MOD_8;
        default: mods = MOD_1;
      endcase
    end
  end

  // Code table of the next job, registered with its other fields. Entries
  // past the last position plus the last lane are never read.
  // verilator lint_off UNUSEDSIGNAL
  reg [TAB_N*2-1:0] start_codes;
  // verilator lint_on UNUSEDSIGNAL

  always @(*) begin
    if (start_two_bits) begin
      case (start_qm)
        4'd2: start_codes = CODES_2B_Q2;
        4'd4: start_codes = CODES_2B_Q4;
        4'd6: start_codes = CODES_2B_Q6;
        4'd8: start_codes = CODES_2B_Q8;
        default: start_codes = CODES_2B_Q1;
      endcase
    end else begin
      case (start_qm)
        4'd2: start_codes = CODES_1B_Q2;
        4'd4: start_codes = CODES_1B_Q4;
        4'd6: start_codes = CODES_1B_Q6;
        4'd8: start_codes = CODES_1B_Q8;
        default: start_codes = CODES_1B_Q1;
      endcase
    end
  end

  wire take = open_reg && s_valid;
  wire [POS_W:0] cnt_wide = {{(POS_W + 1 - CNT_W) {1'b0}}, s_cnt};
  wire [POS_W:0] pos_sum = {1'b0, pos_reg} + cnt_wide;
  wire [POS_W-1:0] pos_after = rm_reg ? pos_sum[POS_W-1:0] : mods[pos_sum*POS_W+:POS_W];
  // verilator lint_off UNUSEDSIGNAL
  wire [CNT_W-1:0] last_lane = s_cnt - 1'b1;
  // verilator lint_on UNUSEDSIGNAL

  assign s_ready = open_reg;
  assign job_in_done = take && s_last;

  // One-hot copies of the position, each serving a quarter of the lanes
  wire [POS_N*POS_COPIES-1:0] pos_hot;

  genvar copy;
  generate
    for (copy = 0; copy < POS_COPIES; copy = copy + 1) begin : g_pos_copy
      (* keep *) reg [POS_N-1:0] hot_reg;

      always @(posedge clk) begin
        if (!rst_n) hot_reg <= {{(POS_N - 1) {1'b0}}, 1'b1};
        else if (take && s_last) hot_reg <= {{(POS_N - 1) {1'b0}}, 1'b1};
        else if (take) hot_reg <= {{(POS_N - 1) {1'b0}}, 1'b1} << pos_after;
      end

      assign pos_hot[copy*POS_N+:POS_N] = hot_reg;
    end
  endgenerate

  // Lane decode. Data of lanes past the count is zeroed, and data of cycles
  // without a beat is left as it falls, because only valid beats are summed.
  reg [1:0] lane_code[0:LLR_LANES-1];
  reg signed [`PUD_LLR_W:0] lane_value[0:LLR_LANES-1];
  reg signed [`PUD_LLR_W:0] lane_negated[0:LLR_LANES-1];
  reg lane_flip[0:LLR_LANES-1];
  reg lane_used[0:LLR_LANES-1];
  reg [POS_N-1:0] lane_hot;
  integer lane;
  integer slot;

  always @(*) begin
    for (lane = 0; lane < LLR_LANES; lane = lane + 1) begin
      lane_hot = pos_hot[(lane%POS_COPIES)*POS_N+:POS_N];
      lane_code[lane] = 2'd0;
      for (slot = 0; slot < POS_N; slot = slot + 1) begin
        lane_code[lane] = lane_code[lane] | ({2{lane_hot[slot]}} & codes_reg[(slot+lane)*2+:2]);
      end
      lane_used[lane] = lane < s_cnt;
      lane_value[lane] = lane_used[lane] ? $signed(
          {s_data[lane*`PUD_LLR_W+`PUD_LLR_W-1], s_data[lane*`PUD_LLR_W+:`PUD_LLR_W]}
      ) : 9'sd0;
      lane_negated[lane] = -lane_value[lane];
      lane_flip[lane] = (lane == 0) ? (s_scr[0] ^ scr_prev_reg) :
          (s_scr[lane] ^ s_scr[(lane>0)?lane-1 : 0]);
    end
  end

  // Stage 1: rotate for Reed-Muller, mask per output for small payloads
  reg signed [`PUD_LLR_W:0] rotate_next[0:UCI_LANES-1];
  reg [POS_N-1:0] rotate_hot;
  integer target;

  always @(*) begin
    for (target = 0; target < UCI_LANES; target = target + 1) begin
      rotate_next[target] = {(`PUD_LLR_W + 1) {1'b0}};
      for (lane = 0; lane < LLR_LANES; lane = lane + 1) begin
        rotate_hot = pos_hot[(lane%POS_COPIES)*POS_N+:POS_N];
        rotate_next[target] = rotate_next[target] |
            ({(`PUD_LLR_W + 1) {rotate_hot[(target-lane+POS_N)%POS_N]}} & lane_value[lane]);
      end
    end
  end

  reg                       st1_valid_reg;
  reg                       st1_first_reg;
  reg                       st1_last_reg;
  reg                       st1_rm_reg;
  reg signed [`PUD_LLR_W:0] st1_rotate_reg    [0:UCI_LANES-1];
  reg signed [`PUD_LLR_W:0] st1_c0_reg        [0:LLR_LANES-1];
  reg signed [`PUD_LLR_W:0] st1_c1_reg        [0:LLR_LANES-1];
  reg signed [`PUD_LLR_W:0] st1_c2_reg        [0:LLR_LANES-1];
  reg                       first_pending_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      st1_valid_reg <= 1'b0;
      st1_first_reg <= 1'b0;
      st1_last_reg  <= 1'b0;
      st1_rm_reg    <= 1'b0;
    end else begin
      st1_valid_reg <= take;
      st1_first_reg <= take && first_pending_reg;
      st1_last_reg  <= take && s_last;
      st1_rm_reg    <= rm_reg;
    end
  end

  always @(posedge clk) begin
    for (target = 0; target < UCI_LANES; target = target + 1) begin
      st1_rotate_reg[target] <= rotate_next[target];
    end
    // A y placeholder joins c0 with the sign of the two scrambling bits
    for (lane = 0; lane < LLR_LANES; lane = lane + 1) begin
      if (lane_code[lane] == CODE_C0) st1_c0_reg[lane] <= lane_value[lane];
      else if (lane_code[lane] == CODE_C1 && !two_bits_reg)
        st1_c0_reg[lane] <= lane_flip[lane] ? lane_negated[lane] : lane_value[lane];
      else st1_c0_reg[lane] <= 9'sd0;
      st1_c1_reg[lane] <= (lane_code[lane] == CODE_C1 && two_bits_reg) ? lane_value[lane] : 9'sd0;
      st1_c2_reg[lane] <= (lane_code[lane] == CODE_C2) ? lane_value[lane] : 9'sd0;
    end
  end

  // Stage 2: lane sums
  wire signed [SUM_W-1:0] sum_c0;
  wire signed [SUM_W-1:0] sum_c1;
  wire signed [SUM_W-1:0] sum_c2;
  wire [LLR_LANES*(`PUD_LLR_W+1)-1:0] c0_flat;
  wire [LLR_LANES*(`PUD_LLR_W+1)-1:0] c1_flat;
  wire [LLR_LANES*(`PUD_LLR_W+1)-1:0] c2_flat;

  genvar flat_lane;
  generate
    for (flat_lane = 0; flat_lane < LLR_LANES; flat_lane = flat_lane + 1) begin : g_flat
      assign c0_flat[flat_lane*(`PUD_LLR_W+1)+:(`PUD_LLR_W+1)] = st1_c0_reg[flat_lane];
      assign c1_flat[flat_lane*(`PUD_LLR_W+1)+:(`PUD_LLR_W+1)] = st1_c1_reg[flat_lane];
      assign c2_flat[flat_lane*(`PUD_LLR_W+1)+:(`PUD_LLR_W+1)] = st1_c2_reg[flat_lane];
    end
  endgenerate

  pud_uci_rr_sum #(
      .LANES(LLR_LANES),
      .IN_W (`PUD_LLR_W + 1),
      .OUT_W(SUM_W)
  ) u_sum_c0 (
      .values(c0_flat),
      .sum   (sum_c0)
  );

  pud_uci_rr_sum #(
      .LANES(LLR_LANES),
      .IN_W (`PUD_LLR_W + 1),
      .OUT_W(SUM_W)
  ) u_sum_c1 (
      .values(c1_flat),
      .sum   (sum_c1)
  );

  pud_uci_rr_sum #(
      .LANES(LLR_LANES),
      .IN_W (`PUD_LLR_W + 1),
      .OUT_W(SUM_W)
  ) u_sum_c2 (
      .values(c2_flat),
      .sum   (sum_c2)
  );

  reg                        st2_valid_reg;
  // One copy of the first flag per accumulator keeps its fanout low
  reg        [UCI_LANES-1:0] st2_first_reg;
  reg                        st2_last_reg;
  reg signed [    SUM_W-1:0] st2_add_reg   [0:UCI_LANES-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      st2_valid_reg <= 1'b0;
      st2_first_reg <= {UCI_LANES{1'b0}};
      st2_last_reg  <= 1'b0;
    end else begin
      st2_valid_reg <= st1_valid_reg;
      st2_first_reg <= {UCI_LANES{st1_first_reg}};
      st2_last_reg  <= st1_last_reg;
    end
  end

  always @(posedge clk) begin
    for (target = 0; target < UCI_LANES; target = target + 1) begin
      if (st1_rm_reg) begin
        st2_add_reg[target] <= {
          {(SUM_W - `PUD_LLR_W - 1) {st1_rotate_reg[target][`PUD_LLR_W]}}, st1_rotate_reg[target]
        };
      end else begin
        st2_add_reg[target] <= (target == 0) ? sum_c0 :
            (target == 1) ? sum_c1 : (target == 2) ? sum_c2 : {SUM_W{1'b0}};
      end
    end
  end

  // Stage 3: accumulators, split at bit 16. The carry into the upper part,
  // less the sign of the addend, is added one cycle later, which keeps the
  // long carry chain out of the loop. The result is taken a cycle after the
  // last addition for that reason.
  localparam LOW_W = 16;
  localparam HIGH_W = ACC_W - LOW_W;

  reg [LOW_W-1:0] acc_low_reg[0:UCI_LANES-1];
  reg [HIGH_W-1:0] acc_high_reg[0:UCI_LANES-1];
  reg [1:0] carry_reg[0:UCI_LANES-1];
  reg [LOW_W:0] low_sum[0:UCI_LANES-1];
  reg [HIGH_W-1:0] carry_wide[0:UCI_LANES-1];
  reg result_wait_reg;
  reg result_load_reg;

  always @(*) begin
    for (target = 0; target < UCI_LANES; target = target + 1) begin
      // Carry of the previous addition, as -1, 0 or +1
      carry_wide[target] = {{(HIGH_W - 2) {carry_reg[target][1]}}, carry_reg[target]};
      low_sum[target] = {1'b0, st2_first_reg[target] ? {LOW_W{1'b0}} : acc_low_reg[target]} +
          {1'b0, {(LOW_W - SUM_W) {st2_add_reg[target][SUM_W-1]}}, st2_add_reg[target]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (target = 0; target < UCI_LANES; target = target + 1) begin
        acc_low_reg[target]  <= {LOW_W{1'b0}};
        acc_high_reg[target] <= {HIGH_W{1'b0}};
        carry_reg[target]    <= 2'd0;
      end
      result_wait_reg <= 1'b0;
      result_load_reg <= 1'b0;
    end else begin
      for (target = 0; target < UCI_LANES; target = target + 1) begin
        if (st2_valid_reg) begin
          acc_low_reg[target] <= low_sum[target][LOW_W-1:0];
          carry_reg[target] <= {1'b0, low_sum[target][LOW_W]} -
              {1'b0, st2_add_reg[target][SUM_W-1]};
        end else begin
          carry_reg[target] <= 2'd0;
        end
        if (st2_valid_reg && st2_first_reg[target]) acc_high_reg[target] <= {HIGH_W{1'b0}};
        else acc_high_reg[target] <= acc_high_reg[target] + carry_wide[target];
      end
      result_wait_reg <= st2_valid_reg && st2_last_reg;
      result_load_reg <= result_wait_reg;
    end
  end

  reg signed [ACC_W-1:0] acc[0:UCI_LANES-1];

  always @(*) begin
    for (target = 0; target < UCI_LANES; target = target + 1) begin
      acc[target] = {acc_high_reg[target], acc_low_reg[target]};
    end
  end

  // The job registers stay put until the result is loaded, because no job
  // starts while a last beat is still in the pipeline
  wire rm_result_reg = rm_reg;
  wire two_bits_result_reg = two_bits_reg;
  wire [`PUD_TAG_W-1:0] tag_result_reg = tag_reg;
  wire [`PUD_SLOT_W-1:0] slot_result_reg = slot_reg;

  // Saturate into the result queue
  reg [UCI_LANES*`PUD_LLR_W-1:0] result_data;
  reg [UCI_LANES-1:0] result_mask;

  always @(*) begin
    for (target = 0; target < UCI_LANES; target = target + 1) begin
      result_mask[target] = rm_result_reg || (target < (two_bits_result_reg ? 3 : 1));
      if (!result_mask[target]) result_data[target*`PUD_LLR_W+:`PUD_LLR_W] = 8'd0;
      else if (acc[target] > 127) result_data[target*`PUD_LLR_W+:`PUD_LLR_W] = 8'd127;
      else if (acc[target] < -127) result_data[target*`PUD_LLR_W+:`PUD_LLR_W] = 8'h81;
      else result_data[target*`PUD_LLR_W+:`PUD_LLR_W] = acc[target][`PUD_LLR_W-1:0];
    end
  end

  wire [5:0] result_count = rm_result_reg ? 6'd32 : two_bits_result_reg ? 6'd3 : 6'd1;
  // The start credit leaves room for every result, so the ready is only
  // watched by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  wire result_ready;
  // verilator lint_on UNUSEDSIGNAL

  pud_fifo #(
      .WIDTH(RES_W),
      .DEPTH(2)
  ) u_result (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(result_load_reg),
      .s_ready(result_ready),
      .s_data ({result_data, result_count, tag_result_reg, slot_result_reg}),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data ({m_data, m_count, m_tag, m_slot}),
      .level  ()
  );

  // Job control. The job fields follow the queue head while the fold and
  // its pipeline are empty, so they hold the started job's fields without
  // waiting on the late start. The position returns to zero with the job's
  // last beat for the same reason.
  wire result_pop = m_valid && m_ready;
  wire fold_empty = !open_reg && !st1_valid_reg && !st2_valid_reg && !result_wait_reg &&
      !result_load_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
      rm_reg <= 1'b0;
      two_bits_reg <= 1'b0;
      pos_reg <= {POS_W{1'b0}};
      scr_prev_reg <= 1'b0;
      first_pending_reg <= 1'b0;
      pending_reg <= 2'd0;
    end else begin
      if (start) open_reg <= 1'b1;
      else if (take && s_last) open_reg <= 1'b0;
      if (fold_empty) begin
        rm_reg <= start_rm;
        two_bits_reg <= start_two_bits;
      end
      if (!open_reg) begin
        first_pending_reg <= 1'b1;
      end else if (take) begin
        pos_reg <= s_last ? {POS_W{1'b0}} : pos_after;
        scr_prev_reg <= s_scr[last_lane[LANE_W-1:0]];
        first_pending_reg <= 1'b0;
      end
      pending_reg <= pending_reg + start - result_pop;
    end
  end

  always @(posedge clk) begin
    if (fold_empty) begin
      qm_reg    <= start_qm;
      tag_reg   <= start_tag;
      slot_reg  <= start_slot;
      codes_reg <= start_codes[CODE_N*2-1:0];
    end
  end

  // A job may start only while its result has a queue entry
  assign credit = (pending_reg < 2'd2) && fold_empty;
  assign busy = open_reg || (pending_reg != 2'd0);

endmodule
