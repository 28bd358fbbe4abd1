// Descriptor fetch and symbol plan checks
//
// We keep up to one descriptor read per job slot outstanding, all on ID 0, so
// bursts return whole and in issue order and each belongs to the next slot in
// turn. The first eight beats of a burst go to the slot's header RAM, symbol
// records are assembled and checked in a two-stage pipeline and written to
// the slot's plan RAM. The class totals are checked against the G fields
// once the last symbol has gone by, so each burst leaves a short summary.
`include "pud_defs.vh"

module pud_fe_fetch (
    input wire clk,
    input wire rst_n,

    // Fetch request
    input  wire                   start,
    input  wire [`PUD_ADDR_W-1:0] start_addr,
    output wire                   can_start,
    output wire                   issued,
    output wire                   busy,

    // Descriptor read master
    output wire                        m_axi_desc_arvalid,
    input  wire                        m_axi_desc_arready,
    output wire [  `PUD_DESC_ID_W-1:0] m_axi_desc_arid,
    output wire [     `PUD_ADDR_W-1:0] m_axi_desc_araddr,
    output wire [                 7:0] m_axi_desc_arlen,
    output wire [                 2:0] m_axi_desc_arsize,
    output wire [                 1:0] m_axi_desc_arburst,
    input  wire                        m_axi_desc_rvalid,
    output wire                        m_axi_desc_rready,
    input  wire [  `PUD_DESC_ID_W-1:0] m_axi_desc_rid,
    input  wire [`PUD_DESC_DATA_W-1:0] m_axi_desc_rdata,
    input  wire [                 1:0] m_axi_desc_rresp,
    input  wire                        m_axi_desc_rlast,

    // Header RAM write port
    output wire                        header_wr_en,
    output wire [     `PUD_SLOT_W+2:0] header_wr_addr,
    output wire [`PUD_DESC_DATA_W-1:0] header_wr_data,

    // Plan RAM write port
    output wire                   plan_wr_en,
    output wire [`PUD_SLOT_W+3:0] plan_wr_addr,
    output wire [`PUD_SREC_W-1:0] plan_wr_data,

    // Summary of a finished burst
    output wire                   summary_valid,
    output wire [`PUD_SLOT_W-1:0] summary_slot,
    output wire                   summary_axi_error,
    output wire                   summary_plan_fail,
    output wire [           15:0] summary_ulsch_res,
    output wire [   `PUD_A_W-1:0] summary_total_llr,

    // Events
    output wire stray,
    output wire axi_err_beat
);

  localparam [5:0] LAST_BEAT = 6'd63;
  localparam [7:0] BURST_LEN = 8'd63;
  localparam [2:0] BURST_SIZE = 3'd3;
  localparam [5:0] FIRST_PLAN_BEAT = 6'd8;
  localparam [5:0] LAST_PLAN_BEAT = 6'd42;
  localparam [5:0] QM_BEAT = 6'd0;
  localparam [5:0] NL_BEAT = 6'd1;
  localparam [5:0] ACK_BEAT = 6'd4;
  localparam [5:0] G_CSI1_BEAT = 6'd5;
  localparam [5:0] G_CSI2_BEAT = 6'd6;
  localparam [5:0] G_ULSCH_BEAT = 6'd7;
  localparam TOTAL_W = `PUD_E_W + 1;
  localparam [`PUD_SLOT_W:0] NO_READS = {(`PUD_SLOT_W + 1) {1'b0}};

  // Request and burst state
  reg                    arvalid_reg;
  reg                    issued_reg;
  reg  [`PUD_ADDR_W-1:0] araddr_reg;
  reg  [  `PUD_SLOT_W:0] outstanding_reg;
  reg  [`PUD_SLOT_W-1:0] burst_slot_reg;
  reg  [            5:0] beat_reg;
  reg                    axi_error_reg;

  wire                   ar_fire = arvalid_reg && m_axi_desc_arready;
  wire                   r_fire = m_axi_desc_rvalid && m_axi_desc_rready;
  wire                   beat_ok = r_fire && (outstanding_reg != NO_READS);

  // Every read uses ID 0, so the returned ID carries nothing
  wire                   unused_rid = ^{m_axi_desc_rid, m_axi_desc_rresp[0]};
  wire                   last_beat = beat_ok && (m_axi_desc_rlast || beat_reg == LAST_BEAT);

  assign m_axi_desc_arvalid = rst_n && arvalid_reg;
  assign m_axi_desc_arid = {`PUD_DESC_ID_W{1'b0}};
  assign m_axi_desc_araddr = araddr_reg;
  assign m_axi_desc_arlen = BURST_LEN;
  assign m_axi_desc_arsize = BURST_SIZE;
  assign m_axi_desc_arburst = `PUD_AXI_BURST_INCR;
  assign m_axi_desc_rready = rst_n;

  // RING_HEAD moves the cycle after an issue, so the next request waits a cycle
  assign can_start = !arvalid_reg && !issued_reg;
  assign issued = ar_fire;
  assign stray = r_fire && (outstanding_reg == NO_READS);
  assign axi_err_beat = beat_ok && m_axi_desc_rresp[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      arvalid_reg     <= 1'b0;
      issued_reg      <= 1'b0;
      outstanding_reg <= NO_READS;
      burst_slot_reg  <= {`PUD_SLOT_W{1'b0}};
      beat_reg        <= 6'd0;
      axi_error_reg   <= 1'b0;
    end else begin
      issued_reg <= ar_fire;
      if (start && can_start) arvalid_reg <= 1'b1;
      if (ar_fire) begin
        arvalid_reg <= 1'b0;
      end

      case ({
        ar_fire, last_beat
      })
        2'b10:   outstanding_reg <= outstanding_reg + 1'b1;
        2'b01:   outstanding_reg <= outstanding_reg - 1'b1;
        default: ;
      endcase

      if (beat_ok) begin
        beat_reg <= last_beat ? 6'd0 : beat_reg + 1'b1;
        axi_error_reg <= !last_beat && (axi_error_reg || m_axi_desc_rresp[1]);
        if (last_beat) burst_slot_reg <= burst_slot_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (start && can_start) araddr_reg <= start_addr;
  end

  // Header words go to the slot's header RAM. A beat with an error response
  // is stored as zeros, so a job whose first beat failed reports TAG and PART1 as 0.
  assign header_wr_en   = beat_ok && (beat_reg < FIRST_PLAN_BEAT);
  assign header_wr_addr = {burst_slot_reg, beat_reg[2:0]};
  assign header_wr_data = m_axi_desc_rresp[1] ? {`PUD_DESC_DATA_W{1'b0}} : m_axi_desc_rdata;

  // Job fields needed while the plan streams in
  reg [2:0] nl_reg;
  reg [3:0] qm_reg;
  reg [3:0] nsym_reg;
  reg ack_large_reg;
  reg [5:0] lpr_reg;
  reg [`PUD_E_W-1:0] g_reg[0:3];

  always @(posedge clk) begin
    if (beat_ok && beat_reg == QM_BEAT) qm_reg <= m_axi_desc_rdata[63:60];
    if (beat_ok && beat_reg == NL_BEAT) begin
      nl_reg   <= m_axi_desc_rdata[2:0];
      nsym_reg <= m_axi_desc_rdata[11:8];
    end
    if (beat_ok && beat_reg == ACK_BEAT) begin
      ack_large_reg <= m_axi_desc_rdata[10:0] > 11'd2;
      g_reg[0] <= m_axi_desc_rdata[52:32];
    end
    if (beat_ok && beat_reg == G_CSI1_BEAT) g_reg[1] <= m_axi_desc_rdata[52:32];
    if (beat_ok && beat_reg == G_CSI2_BEAT) g_reg[2] <= m_axi_desc_rdata[52:32];
    if (beat_ok && beat_reg == G_ULSCH_BEAT) g_reg[3] <= m_axi_desc_rdata[20:0];
    lpr_reg <= {3'd0, nl_reg} * {2'd0, qm_reg};
  end

  // Symbol record assembly
  reg [2:0] sym_pos_reg;
  reg [3:0] sym_idx_reg;
  reg [31:0] asm_reg[0:3];

  wire [31:0] word0 = m_axi_desc_rdata[31:0];
  wire [31:0] word1 = m_axi_desc_rdata[63:32];
  wire plan_beat = beat_ok && beat_reg >= FIRST_PLAN_BEAT && beat_reg <= LAST_PLAN_BEAT;
  wire complete0 = sym_pos_reg == 3'd4;
  wire complete1 = sym_pos_reg == 3'd3;

  reg s1_valid_reg;
  reg s1_end_reg;
  reg s1_axi_error_reg;
  reg [`PUD_SLOT_W-1:0] s1_slot_reg;
  reg [3:0] s1_sym_reg;
  reg [31:0] s1_word_reg[0:4];

  reg s2_valid_reg;
  reg s2_end_reg;
  reg s2_axi_error_reg;
  reg [`PUD_SLOT_W-1:0] s2_slot_reg;
  reg [3:0] s2_sym_reg;
  reg [11:0] s2_cnt_reg[0:3];
  reg [11:0] s2_d_reg[0:3];
  reg [17:0] s2_prod_low_reg[0:3];
  reg [17:0] s2_prod_high_reg[0:3];
  reg [13:0] s2_size_reg[0:3];
  reg [13:0] s2_ulsch_reg;
  reg [14:0] s2_llr_low_reg[0:2];
  reg [14:0] s2_llr_high_reg[0:2];
  reg [14:0] s2_ackl_low_reg;
  reg [14:0] s2_ackl_high_reg;
  reg [16:0] s2_nllr_reg;
  reg [11:0] s2_nre_reg;
  reg s2_hop_reg;
  reg s2_dmrs_reg;

  // The end of a burst travels with the records so the summary follows its last symbol
  always @(posedge clk) begin
    if (!rst_n) begin
      sym_pos_reg  <= 3'd0;
      sym_idx_reg  <= 4'd0;
      s1_valid_reg <= 1'b0;
      s1_end_reg   <= 1'b0;
    end else begin
      s1_valid_reg <= 1'b0;
      s1_end_reg   <= last_beat;

      // One record completes on at most one word of a beat
      if (plan_beat) begin
        if (complete0) begin
          sym_pos_reg <= 3'd1;
        end else if (complete1) begin
          sym_pos_reg <= 3'd0;
        end else begin
          sym_pos_reg <= sym_pos_reg + 3'd2;
        end
        if (complete0 || complete1) begin
          sym_idx_reg  <= sym_idx_reg + 1'b1;
          s1_valid_reg <= sym_idx_reg < nsym_reg;
        end
      end

      if (last_beat) begin
        sym_pos_reg <= 3'd0;
        sym_idx_reg <= 4'd0;
      end
    end
  end

  always @(posedge clk) begin
    s1_axi_error_reg <= axi_error_reg || axi_err_beat;
    s1_slot_reg <= burst_slot_reg;

    if (plan_beat) begin
      if (complete0) begin
        asm_reg[0] <= word1;
        s1_word_reg[0] <= asm_reg[0];
        s1_word_reg[1] <= asm_reg[1];
        s1_word_reg[2] <= asm_reg[2];
        s1_word_reg[3] <= asm_reg[3];
        s1_word_reg[4] <= word0;
      end else if (complete1) begin
        s1_word_reg[0] <= asm_reg[0];
        s1_word_reg[1] <= asm_reg[1];
        s1_word_reg[2] <= asm_reg[2];
        s1_word_reg[3] <= word0;
        s1_word_reg[4] <= word1;
      end else begin
        asm_reg[sym_pos_reg[1:0]] <= word0;
        asm_reg[sym_pos_reg[1:0]+2'd1] <= word1;
      end
      s1_sym_reg <= sym_idx_reg;
    end
  end

  // Set sizes and spacing products
  wire [11:0] nre = s1_word_reg[0][11:0];
  wire [11:0] rsv_cnt = s1_word_reg[1][11:0];
  wire [11:0] rsv_d = s1_word_reg[1][27:16];
  wire [11:0] ack_cnt = s1_word_reg[2][11:0];
  wire [11:0] ack_d = s1_word_reg[2][27:16];
  wire [11:0] csi1_cnt = s1_word_reg[3][11:0];
  wire [11:0] csi1_d = s1_word_reg[3][27:16];
  wire [11:0] csi2_cnt = s1_word_reg[4][11:0];
  wire [11:0] csi2_d = s1_word_reg[4][27:16];
  wire [11:0] ackl = ack_large_reg ? ack_cnt : 12'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
      s2_end_reg   <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
      s2_end_reg   <= s1_end_reg;
    end
  end

  always @(posedge clk) begin
    s2_axi_error_reg <= s1_axi_error_reg;
    s2_slot_reg <= s1_slot_reg;
    s2_sym_reg <= s1_sym_reg;
    s2_cnt_reg[0] <= rsv_cnt;
    s2_cnt_reg[1] <= ack_cnt;
    s2_cnt_reg[2] <= csi1_cnt;
    s2_cnt_reg[3] <= csi2_cnt;
    s2_d_reg[0] <= rsv_d;
    s2_d_reg[1] <= ack_d;
    s2_d_reg[2] <= csi1_d;
    s2_d_reg[3] <= csi2_d;
    s2_prod_low_reg[0] <= {6'd0, rsv_cnt} * {12'd0, rsv_d[5:0]};
    s2_prod_low_reg[1] <= {6'd0, ack_cnt} * {12'd0, ack_d[5:0]};
    s2_prod_low_reg[2] <= {6'd0, csi1_cnt} * {12'd0, csi1_d[5:0]};
    s2_prod_low_reg[3] <= {6'd0, csi2_cnt} * {12'd0, csi2_d[5:0]};
    s2_prod_high_reg[0] <= {6'd0, rsv_cnt} * {12'd0, rsv_d[11:6]};
    s2_prod_high_reg[1] <= {6'd0, ack_cnt} * {12'd0, ack_d[11:6]};
    s2_prod_high_reg[2] <= {6'd0, csi1_cnt} * {12'd0, csi1_d[11:6]};
    s2_prod_high_reg[3] <= {6'd0, csi2_cnt} * {12'd0, csi2_d[11:6]};
    s2_size_reg[0] <= {2'b00, nre};
    s2_size_reg[1] <= ack_large_reg ? {2'b00, nre} : {2'b00, rsv_cnt};
    s2_size_reg[2] <= {2'b00, nre} - {2'b00, rsv_cnt} - {2'b00, ackl};
    s2_size_reg[3] <= {2'b00, nre} - {2'b00, csi1_cnt} - {2'b00, ackl};
    s2_ulsch_reg <= {2'b00, nre} - {2'b00, csi1_cnt} - {2'b00, csi2_cnt} - {2'b00, ackl};
    s2_llr_low_reg[0] <= {3'd0, ack_cnt} * {12'd0, lpr_reg[2:0]};
    s2_llr_high_reg[0] <= {3'd0, ack_cnt} * {12'd0, lpr_reg[5:3]};
    s2_llr_low_reg[1] <= {3'd0, csi1_cnt} * {12'd0, lpr_reg[2:0]};
    s2_llr_high_reg[1] <= {3'd0, csi1_cnt} * {12'd0, lpr_reg[5:3]};
    s2_llr_low_reg[2] <= {3'd0, csi2_cnt} * {12'd0, lpr_reg[2:0]};
    s2_llr_high_reg[2] <= {3'd0, csi2_cnt} * {12'd0, lpr_reg[5:3]};
    s2_ackl_low_reg <= {3'd0, ackl} * {12'd0, lpr_reg[2:0]};
    s2_ackl_high_reg <= {3'd0, ackl} * {12'd0, lpr_reg[5:3]};
    s2_nllr_reg <= nre * lpr_reg;
    s2_nre_reg <= nre;
    s2_hop_reg <= s1_word_reg[0][12];
    s2_dmrs_reg <= s1_word_reg[0][13];
  end

  // Set checks, class sums and the plan write
  //
  // The last position of a set, (count - 1) * spacing, must fall inside the set.
  // We compare count * spacing with size + spacing instead and register the
  // product in two halves, so the decrement and the final add leave the
  // multiplier's stage.
  reg     [ 3:0] class_fail;
  reg     [23:0] class_span;
  reg     [14:0] class_bound;
  integer        class_index;

  always @(*) begin
    for (class_index = 0; class_index < 4; class_index = class_index + 1) begin
      class_span = {6'd0, s2_prod_low_reg[class_index]} + {s2_prod_high_reg[class_index], 6'd0};
      class_bound = {1'b0, s2_size_reg[class_index]} + {3'd0, s2_d_reg[class_index]};
      class_fail[class_index] = (s2_cnt_reg[class_index] != 12'd0) &&
          ((s2_d_reg[class_index] == 12'd0) || s2_size_reg[class_index][13] ||
           (class_span >= {9'd0, class_bound}));
    end
  end

  wire                   rsv_fail = ack_large_reg && (s2_cnt_reg[0] != 12'd0);

  // A symbol without REs has no beat on the LLR stream, so its job is rejected
  wire                   empty_fail = s2_nre_reg == 12'd0;

  reg                    s3_end_reg;
  reg                    s3_axi_error_reg;
  reg  [`PUD_SLOT_W-1:0] s3_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_end_reg <= 1'b0;
    end else begin
      s3_end_reg <= s2_end_reg;
    end
  end

  always @(posedge clk) begin
    s3_axi_error_reg <= s2_axi_error_reg;
    s3_slot_reg      <= s2_slot_reg;
  end

  // Plan sums, ready one cycle after the burst's last record
  reg plan_fail_reg;
  reg [TOTAL_W-1:0] class_llr_reg[0:2];
  reg [15:0] ulsch_res_reg;
  reg [`PUD_A_W-1:0] total_llr_reg;
  reg [TOTAL_W-1:0] ulsch_llr_reg;
  integer class_total;

  // The UL-SCH total is what the other classes leave of the job's LLRs, so no
  // signed product is needed per symbol. We keep it as a running sum of the
  // per-symbol remainders to take the subtract chain off the summary path.
  // The share of a large HARQ-ACK has its own products, so the accumulator
  // does not wait on the ACK size flag and its fan-out.
  wire [TOTAL_W-1:0] class_llr_step[0:2];
  wire [TOTAL_W-1:0] ack_llr_step = {{(TOTAL_W - 15) {1'b0}}, s2_ackl_low_reg} +
      {{(TOTAL_W - 18) {1'b0}}, s2_ackl_high_reg, 3'd0};
  wire [TOTAL_W-1:0] ulsch_llr_step = {{(TOTAL_W - 17) {1'b0}}, s2_nllr_reg} - class_llr_step[1] -
      class_llr_step[2] - ack_llr_step;

  genvar class_step;
  generate
    for (class_step = 0; class_step < 3; class_step = class_step + 1) begin : g_class_step
      assign class_llr_step[class_step] = {{(TOTAL_W - 15) {1'b0}}, s2_llr_low_reg[class_step]} +
          {{(TOTAL_W - 18) {1'b0}}, s2_llr_high_reg[class_step], 3'd0};
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || s3_end_reg) begin
      plan_fail_reg <= 1'b0;
      ulsch_res_reg <= 16'd0;
      total_llr_reg <= {`PUD_A_W{1'b0}};
      ulsch_llr_reg <= {TOTAL_W{1'b0}};
      for (class_total = 0; class_total < 3; class_total = class_total + 1) begin
        class_llr_reg[class_total] <= {TOTAL_W{1'b0}};
      end
    end else if (s2_valid_reg) begin
      if ((|class_fail) || rsv_fail) plan_fail_reg <= 1'b1;
      if (empty_fail) plan_fail_reg <= 1'b1;
      ulsch_res_reg <= ulsch_res_reg + {{2{s2_ulsch_reg[13]}}, s2_ulsch_reg};
      total_llr_reg <= total_llr_reg + {4'd0, s2_nllr_reg};
      ulsch_llr_reg <= ulsch_llr_reg + ulsch_llr_step;
      for (class_total = 0; class_total < 3; class_total = class_total + 1) begin
        class_llr_reg[class_total] <= class_llr_reg[class_total] + class_llr_step[class_total];
      end
    end
  end

  // Class totals against the G fields
  wire totals_fail = (class_llr_reg[0] != {1'b0, g_reg[0]}) ||
      (class_llr_reg[1] != {1'b0, g_reg[1]}) || (class_llr_reg[2] != {1'b0, g_reg[2]}) ||
      (ulsch_llr_reg != {1'b0, g_reg[3]});

  reg [`PUD_SREC_W-1:0] srec;

  always @(*) begin
    srec                     = {`PUD_SREC_W{1'b0}};
    srec[`PUD_SREC_NLLR]     = s2_nllr_reg;
    srec[`PUD_SREC_NRE]      = s2_nre_reg;
    srec[`PUD_SREC_RSV_CNT]  = s2_cnt_reg[0];
    srec[`PUD_SREC_RSV_D]    = s2_d_reg[0];
    srec[`PUD_SREC_ACK_CNT]  = s2_cnt_reg[1];
    srec[`PUD_SREC_ACK_D]    = s2_d_reg[1];
    srec[`PUD_SREC_CSI1_CNT] = s2_cnt_reg[2];
    srec[`PUD_SREC_CSI1_D]   = s2_d_reg[2];
    srec[`PUD_SREC_CSI2_CNT] = s2_cnt_reg[3];
    srec[`PUD_SREC_CSI2_D]   = s2_d_reg[3];
    srec[`PUD_SREC_HOP]      = s2_hop_reg;
    srec[`PUD_SREC_DMRS]     = s2_dmrs_reg;
    srec[`PUD_SREC_LAST]     = s2_sym_reg == nsym_reg - 4'd1;
  end

  assign plan_wr_en = s2_valid_reg;
  assign plan_wr_addr = {s2_slot_reg, s2_sym_reg};
  assign plan_wr_data = srec;

  assign summary_valid = s3_end_reg;
  assign summary_slot = s3_slot_reg;
  assign summary_axi_error = s3_axi_error_reg;
  assign summary_plan_fail = plan_fail_reg || totals_fail;
  assign summary_ulsch_res = ulsch_res_reg;
  assign summary_total_llr = total_llr_reg;

  assign busy = arvalid_reg || (outstanding_reg != NO_READS) || s1_valid_reg || s1_end_reg ||
      s2_valid_reg || s2_end_reg || s3_end_reg;

endmodule
