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
  localparam CODE_C0 = 2'd0;
  localparam CODE_C1 = 2'd1;
  localparam CODE_C2 = 2'd2;
  localparam CODE_X = 2'd3;
  localparam LANE_W = (LLR_LANES > 1) ? $clog2(LLR_LANES) : 1;
  localparam [7:0] LANES_WIDE = LLR_LANES[7:0];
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

  reg [    TAB_N*2-1:0] codes;
  reg [TAB_N*POS_W-1:0] mods;

  always @(*) begin
    codes = CODES_1B_Q1;
    mods  = MOD_1;
    if (rm_reg) begin
      mods = MOD_1;
    end else if (two_bits_reg) begin
      case (qm_reg)
        4'd2: begin
          codes = CODES_2B_Q2;
          mods  = MOD_6;
        end
        4'd4: begin
          codes = CODES_2B_Q4;
          mods  = MOD_12;
        end
        4'd6: begin
          codes = CODES_2B_Q6;
          mods  = MOD_18;
        end
        4'd8: begin
          codes = CODES_2B_Q8;
          mods  = MOD_24;
        end
        default: begin
          codes = CODES_2B_Q1;
          mods  = MOD_3;
        end
      endcase
    end else begin
      case (qm_reg)
        4'd2: begin
          codes = CODES_1B_Q2;
          mods  = MOD_2;
        end
        4'd4: begin
          codes = CODES_1B_Q4;
          mods  = MOD_4;
        end
        4'd6: begin
          codes = CODES_1B_Q6;
          mods  = MOD_6;
        end
        4'd8: begin
          codes = CODES_1B_Q8;
          mods  = MOD_8;
        end
        default: begin
          codes = CODES_1B_Q1;
          mods  = MOD_1;
        end
      endcase
    end
  end

  wire take = open_reg && s_valid;
  wire [7:0] cnt_wide = {{(8 - CNT_W) {1'b0}}, s_cnt};
  wire [POS_W:0] pos_sum = {1'b0, pos_reg} + cnt_wide[POS_W:0];
  wire [POS_W-1:0] pos_after = rm_reg ? pos_sum[POS_W-1:0] : mods[pos_sum*POS_W+:POS_W];
  // verilator lint_off UNUSEDSIGNAL
  wire [CNT_W-1:0] last_lane = s_cnt - 1'b1;
  // verilator lint_on UNUSEDSIGNAL

  assign s_ready = open_reg;
  assign job_in_done = take && s_last;

  // Lane decode
  reg [1:0] lane_code[0:LLR_LANES-1];
  reg signed [`PUD_LLR_W:0] lane_value[0:LLR_LANES-1];
  reg [5:0] code_index;
  reg flip;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < LLR_LANES; lane = lane + 1) begin
      code_index = rm_reg ? 6'd0 : pos_reg + lane[5:0];
      lane_code[lane] = (take && lane < s_cnt) ? codes[code_index*2+:2] : CODE_X;
      lane_value[lane] =
          $signed({s_data[lane*`PUD_LLR_W+`PUD_LLR_W-1], s_data[lane*`PUD_LLR_W+:`PUD_LLR_W]});
      flip = (lane == 0) ? (s_scr[0] ^ scr_prev_reg) : (s_scr[lane] ^ s_scr[(lane>0)?lane-1 : 0]);
      // A y placeholder joins c0 with the sign of the two scrambling bits
      if (!two_bits_reg && lane_code[lane] == CODE_C1) begin
        if (flip) lane_value[lane] = -lane_value[lane];
        lane_code[lane] = CODE_C0;
      end
    end
  end

  // Stage 1: rotate for Reed-Muller, mask per output for small payloads
  reg signed [`PUD_LLR_W:0] rotate_next[0:UCI_LANES-1];
  reg [4:0] source_lane;
  integer target;

  always @(*) begin
    for (target = 0; target < UCI_LANES; target = target + 1) begin
      source_lane = target[4:0] - pos_reg;
      rotate_next[target] = {(`PUD_LLR_W + 1) {1'b0}};
      if (take && {3'd0, source_lane} < LANES_WIDE && {3'd0, source_lane} < cnt_wide)
        rotate_next[target] = lane_value[source_lane[LANE_W-1:0]];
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
    for (lane = 0; lane < LLR_LANES; lane = lane + 1) begin
      st1_c0_reg[lane] <= (lane_code[lane] == CODE_C0) ? lane_value[lane] : 9'sd0;
      st1_c1_reg[lane] <= (lane_code[lane] == CODE_C1) ? lane_value[lane] : 9'sd0;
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

  // Job control
  wire result_pop = m_valid && m_ready;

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
      if (start) begin
        open_reg <= 1'b1;
        rm_reg <= start_rm;
        two_bits_reg <= start_two_bits;
        pos_reg <= {POS_W{1'b0}};
        first_pending_reg <= 1'b1;
      end else if (take) begin
        pos_reg <= pos_after;
        scr_prev_reg <= s_scr[last_lane[LANE_W-1:0]];
        first_pending_reg <= 1'b0;
        if (s_last) open_reg <= 1'b0;
      end
      pending_reg <= pending_reg + start - result_pop;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      qm_reg   <= start_qm;
      tag_reg  <= start_tag;
      slot_reg <= start_slot;
    end
  end

  // A job may start only while its result has a queue entry
  assign credit = (pending_reg < 2'd2) && !open_reg && !st1_valid_reg &&
      !st2_valid_reg && !result_wait_reg && !result_load_reg;
  assign busy = open_reg || (pending_reg != 2'd0);

endmodule
