// Job parameter calculator
//
// We take the next fetched descriptor's summary, read its header from the
// slot's header RAM and walk it through the segmentation, lifting size,
// circular buffer and rate-matching rules. Two short dividers share the work,
// each division running only as many steps as its quotient has bits, while
// three small units work out the UCI parameters. The results stay in
// registers until every record of the job has been pushed into its queue.
`include "pud_defs.vh"

module pud_fe_calc (
    input wire clk,
    input wire rst_n,

    // Summary of the next fetched descriptor
    input  wire                   start,
    output wire                   start_ready,
    input  wire [`PUD_SLOT_W-1:0] start_slot,
    input  wire                   start_axi_error,
    input  wire                   start_plan_fail,
    input  wire [           15:0] start_ulsch_res,
    input  wire [   `PUD_A_W-1:0] start_total_llr,

    // Header RAM read port
    output wire                        header_rd_en,
    output wire [     `PUD_SLOT_W+2:0] header_rd_addr,
    input  wire [`PUD_DESC_DATA_W-1:0] header_rd_data,

    // Records of the job, held while push_valid is high
    output wire                     busy,
    output wire                     push_valid,
    input  wire                     push_ready,
    output wire                     accepted,
    output wire                     has_ulsch,
    output wire [  `PUD_IJOB_W-1:0] ijob,
    output wire [  `PUD_UJOB_W-1:0] ujob_ack,
    output wire [  `PUD_UJOB_W-1:0] ujob_csi1,
    output wire [  `PUD_UJOB_W-1:0] ujob_csi2,
    output wire [  `PUD_LJOB_W-1:0] ljob,
    output wire [  `PUD_ECMD_W-1:0] ecmd_template,
    output wire [  `PUD_ROWS_W-1:0] rows0,
    output wire [  `PUD_ROWS_W-1:0] rows1,
    output wire [     `PUD_C_W-1:0] c_e0,
    output wire [  `PUD_ADDR_W-1:0] harq_addr,
    output wire [`PUD_NLINES_W-1:0] nlines,
    output wire                     combine,
    output wire                     harq4,
    output wire [     `PUD_C_W-1:0] code_blocks,
    output wire [              3:0] nsym,
    output wire [  `PUD_SLOT_W-1:0] slot,

    // Job report
    output wire [`PUD_TAG_W-1:0] tag,
    output wire                  part1,
    output wire [`PUD_ERR_W-1:0] err_flags,
    output wire [           4:0] expect_parts
);

  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_LOAD = 5'd1;
  localparam [4:0] ST_LOAD_LAST = 5'd2;
  localparam [4:0] ST_TB_SIZE = 5'd3;
  localparam [4:0] ST_CHECK = 5'd4;
  localparam [4:0] ST_SEG_WAIT = 5'd5;
  localparam [4:0] ST_BPRIME = 5'd6;
  localparam [4:0] ST_KP_WAIT = 5'd7;
  localparam [4:0] ST_ZMIN = 5'd8;
  localparam [4:0] ST_ZMIN_WAIT = 5'd9;
  localparam [4:0] ST_LIFT_WAIT = 5'd10;
  localparam [4:0] ST_LIFT = 5'd11;
  localparam [4:0] ST_GEOM = 5'd12;
  localparam [4:0] ST_NFLEN = 5'd13;
  localparam [4:0] ST_K0 = 5'd14;
  localparam [4:0] ST_K0_WAIT = 5'd15;
  localparam [4:0] ST_K0NF = 5'd16;
  localparam [4:0] ST_ROWS_START = 5'd17;
  localparam [4:0] ST_ROWS_ISSUE = 5'd18;
  localparam [4:0] ST_ROWS_WAIT = 5'd19;
  localparam [4:0] ST_ADDR = 5'd20;
  localparam [4:0] ST_UCI_WAIT = 5'd21;
  localparam [4:0] ST_PUSH = 5'd22;

  localparam DIVIDEND_W = 22;
  localparam DIVISOR_W = 16;
  localparam STEPS_W = 5;
  localparam [7:0] MAGIC = 8'hA5;
  localparam [10:0] O_MAX = 11'd1706;
  localparam [21:0] TB_CRC24_MIN = 22'd3825;
  localparam [`PUD_ROWS_W-1:0] ROWS_MIN = 6'd4;
  localparam [2:0] LAST_HEADER_BEAT = 3'd7;

  // Quotient widths: C up to 550, K' and Zc bounded by Kcb, k0 / Zc below m, column below 128
  localparam [STEPS_W-1:0] STEPS_C = 5'd10;
  localparam [STEPS_W-1:0] STEPS_KP = 5'd14;
  localparam [STEPS_W-1:0] STEPS_ZMIN = 5'd10;
  localparam [STEPS_W-1:0] STEPS_QD = 5'd16;
  localparam [STEPS_W-1:0] STEPS_K0 = 5'd6;
  localparam [STEPS_W-1:0] STEPS_COLUMN = 5'd7;

  reg [            4:0] state_reg;

  // Summary of the job
  reg [`PUD_SLOT_W-1:0] slot_reg;
  reg                   axi_error_reg;
  reg                   plan_fail_reg;
  reg [           15:0] ulsch_res_reg;
  reg [   `PUD_A_W-1:0] total_llr_reg;

  // Header load, one 64-bit beat per cycle from the slot's header RAM
  reg [           31:0] word           [0:15];
  reg [            2:0] load_beat_reg;
  reg                   load_valid_reg;
  reg [            2:0] load_index_reg;

  assign start_ready = state_reg == ST_IDLE;
  assign header_rd_en = state_reg == ST_LOAD;
  assign header_rd_addr = {slot_reg, load_beat_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      load_valid_reg <= 1'b0;
    end else begin
      load_valid_reg <= header_rd_en;
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_IDLE) load_beat_reg <= 3'd0;
    else if (header_rd_en) load_beat_reg <= load_beat_reg + 3'd1;
    load_index_reg <= load_beat_reg;
    if (load_valid_reg) begin
      word[{load_index_reg, 1'b0}] <= header_rd_data[31:0];
      word[{load_index_reg, 1'b1}] <= header_rd_data[63:32];
    end
    if (start && state_reg == ST_IDLE) begin
      slot_reg      <= start_slot;
      axi_error_reg <= start_axi_error;
      plan_fail_reg <= start_plan_fail;
      ulsch_res_reg <= start_ulsch_res;
      total_llr_reg <= start_total_llr;
    end
  end

  // Descriptor fields
  wire [           15:0] d_tag = word[0][15:0];
  wire                   d_part1 = word[0][16];
  wire                   d_bypass = word[0][17];
  wire                   d_combine = word[0][18];
  wire                   d_es_syn = word[0][19];
  wire                   d_es_crc = word[0][20];
  wire                   d_harq4 = word[0][21];
  wire                   d_gov = word[0][22];
  wire                   d_cbs = word[0][23];
  wire [            7:0] d_magic = word[0][31:24];
  wire [   `PUD_A_W-1:0] d_a = word[1][20:0];
  wire                   d_bg = word[1][24];
  wire [            3:0] d_qm = word[1][31:28];
  wire [            2:0] d_nl = word[2][2:0];
  wire [            1:0] d_rv = word[2][5:4];
  wire [            3:0] d_nsym = word[2][11:8];
  wire [            5:0] d_iter_limit = word[2][21:16];
  wire [            3:0] d_offset = word[2][27:24];
  wire [            3:0] d_process = word[2][31:28];
  wire [`PUD_ADDR_W-1:0] d_harq_base = {word[4][7:0], word[3][31:9], 9'd0};
  wire [           31:0] d_stride = {word[5][31:9], 9'd0};
  wire [ `PUD_NCB_W-1:0] d_nref = word[6][14:0];
  wire [            5:0] d_min_iter = word[6][21:16];
  wire                   d_soft = word[6][24];
  wire [           15:0] d_rnti = word[7][15:0];
  wire [            9:0] d_nid = word[7][25:16];
  wire [           10:0] d_o_ack = word[8][10:0];
  wire [   `PUD_E_W-1:0] d_g_ack = word[9][20:0];
  wire [           10:0] d_o_csi1 = word[10][10:0];
  wire [   `PUD_E_W-1:0] d_g_csi1 = word[11][20:0];
  wire [           10:0] d_o_csi2 = word[12][10:0];
  wire [   `PUD_E_W-1:0] d_g_csi2 = word[13][20:0];
  wire [`PUD_TIME_W-1:0] d_deadline = word[15];

  wire                   job_ulsch = (d_a != {`PUD_A_W{1'b0}}) && !d_part1;
  // LLRs per RE are registered, since NL and QM arrive early in the header load
  reg  [            5:0] lpr_reg;
  always @(posedge clk) lpr_reg <= {3'd0, d_nl} * {2'd0, d_qm};

  // Every LLR count per RE that passes the header checks (1, 2, 3, 4, 6, 8,
  // 12, 16, 18, 24 or 32) is a sum of at most two powers of two. We register
  // the two shifts with lpr_reg, so the E split needs one adder, not a multiplier.
  reg [2:0] lpr_high_shift_reg;
  reg [2:0] lpr_low_shift_reg;
  reg       lpr_low_en_reg;
  always @(posedge clk) begin
    lpr_low_en_reg     <= 1'b0;
    lpr_low_shift_reg  <= 3'd0;
    lpr_high_shift_reg <= 3'd0;
    case ({3'd0, d_nl} * {2'd0, d_qm})
      6'd2:    lpr_high_shift_reg <= 3'd1;
      6'd4:    lpr_high_shift_reg <= 3'd2;
      6'd8:    lpr_high_shift_reg <= 3'd3;
      6'd16:   lpr_high_shift_reg <= 3'd4;
      6'd32:   lpr_high_shift_reg <= 3'd5;
      6'd3: begin
        lpr_high_shift_reg <= 3'd1;
        lpr_low_en_reg     <= 1'b1;
      end
      6'd6: begin
        lpr_high_shift_reg <= 3'd2;
        lpr_low_shift_reg  <= 3'd1;
        lpr_low_en_reg     <= 1'b1;
      end
      6'd12: begin
        lpr_high_shift_reg <= 3'd3;
        lpr_low_shift_reg  <= 3'd2;
        lpr_low_en_reg     <= 1'b1;
      end
      6'd18: begin
        lpr_high_shift_reg <= 3'd4;
        lpr_low_shift_reg  <= 3'd1;
        lpr_low_en_reg     <= 1'b1;
      end
      6'd24: begin
        lpr_high_shift_reg <= 3'd4;
        lpr_low_shift_reg  <= 3'd3;
        lpr_low_en_reg     <= 1'b1;
      end
      default: ;
    endcase
  end

  function [`PUD_E_W-1:0] times_lpr;
    input [`PUD_E_W-1:0] value;
    input [2:0] high_shift;
    input [2:0] low_shift;
    input low_en;
    begin
      times_lpr = (value << high_shift) + (low_en ? value << low_shift : {`PUD_E_W{1'b0}});
    end
  endfunction

  reg                    fail_reg;
  reg  [           21:0] b_reg;
  reg  [           21:0] c_reg;
  reg  [   `PUD_K_W-1:0] kp_reg;
  reg  [            8:0] zc_reg;
  reg  [            2:0] ils_reg;
  reg  [   `PUD_K_W-1:0] f_reg;
  reg  [ `PUD_NCB_W-1:0] ncb_reg;
  reg  [ `PUD_NCB_W-1:0] fs_reg;
  reg  [ `PUD_NCB_W-1:0] fend_reg;
  reg  [           20:0] k0_scaled_reg;
  reg  [           15:0] ncb_end_reg;
  reg  [           15:0] pad_low_reg;
  reg  [           15:0] pad_high_reg;
  reg  [           21:0] reach_sum0_reg;
  reg  [           21:0] reach_sum1_reg;
  reg  [ `PUD_NCB_W-1:0] nf_len_reg;
  reg  [   `PUD_E_W-1:0] e0_reg;
  reg  [   `PUD_E_W-1:0] e1_reg;
  reg  [           17:0] erow0_reg;
  reg  [           17:0] erow1_reg;
  reg  [   `PUD_C_W-1:0] c_e0_reg;
  reg  [ `PUD_NCB_W-1:0] k0_reg;
  reg  [ `PUD_NCB_W-1:0] k0nf_reg;
  reg  [`PUD_ROWS_W-1:0] rows0_reg;
  reg  [`PUD_ROWS_W-1:0] rows1_reg;
  reg  [`PUD_ADDR_W-1:0] addr_reg;
  reg                    split_wanted_reg;
  reg                    split_seen_reg;

  // Main divider, on the chain from C to the row count of E0
  reg                    div_start;
  reg  [    STEPS_W-1:0] div_steps;
  reg  [ DIVIDEND_W-1:0] div_dividend;
  reg  [  DIVISOR_W-1:0] div_divisor;
  wire                   div_done;
  wire [ DIVIDEND_W-1:0] div_quotient;
  wire [  DIVISOR_W-1:0] div_remainder;
  wire                   unused_div_busy;

  // Split divider, for the E split and the row count of E1
  reg                    split_start;
  reg  [ DIVIDEND_W-1:0] split_dividend;
  reg  [  DIVISOR_W-1:0] split_divisor;
  reg  [    STEPS_W-1:0] split_steps;
  wire                   split_done;
  wire [ DIVIDEND_W-1:0] split_quotient;
  wire [  DIVISOR_W-1:0] split_remainder;
  wire                   unused_split_busy;

  // Requests are registered before the dividers to keep the operand muxes off their paths
  reg                    div_start_reg;
  reg  [    STEPS_W-1:0] div_steps_reg;
  reg  [ DIVIDEND_W-1:0] div_dividend_reg;
  reg  [  DIVISOR_W-1:0] div_divisor_reg;
  reg                    split_start_reg;
  reg  [    STEPS_W-1:0] split_steps_reg;
  reg  [ DIVIDEND_W-1:0] split_dividend_reg;
  reg  [  DIVISOR_W-1:0] split_divisor_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      div_start_reg   <= 1'b0;
      split_start_reg <= 1'b0;
    end else begin
      div_start_reg   <= div_start;
      split_start_reg <= split_start;
    end
  end

  always @(posedge clk) begin
    div_steps_reg      <= div_steps;
    div_dividend_reg   <= div_dividend;
    div_divisor_reg    <= div_divisor;
    split_steps_reg    <= split_steps;
    split_dividend_reg <= split_dividend;
    split_divisor_reg  <= split_divisor;
  end

  pud_fe_divider #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (DIVISOR_W),
      .STEPS_W   (STEPS_W)
  ) u_divider (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (div_start_reg),
      .steps    (div_steps_reg),
      .dividend (div_dividend_reg),
      .divisor  (div_divisor_reg),
      .busy     (unused_div_busy),
      .done     (div_done),
      .quotient (div_quotient),
      .remainder(div_remainder)
  );

  pud_fe_divider #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (DIVISOR_W),
      .STEPS_W   (STEPS_W)
  ) u_split_divider (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (split_start_reg),
      .steps    (split_steps_reg),
      .dividend (split_dividend_reg),
      .divisor  (split_divisor_reg),
      .busy     (unused_split_busy),
      .done     (split_done),
      .quotient (split_quotient),
      .remainder(split_remainder)
  );

  // Lifting size
  reg  [10:0] zmin_reg;
  wire        lift_found;
  wire [ 8:0] lift_zc;
  wire [ 2:0] lift_ils;

  pud_fe_lifting u_lifting (
      .clk  (clk),
      .zmin (zmin_reg),
      .found(lift_found),
      .zc   (lift_zc),
      .ils  (lift_ils)
  );

  // UCI classes
  wire [         2:0] uci_done;
  wire [         1:0] uci_mode     [0:2];
  wire [         2:0] uci_two_seg;
  wire [         3:0] uci_nlog2    [0:2];
  wire [        13:0] uci_eseg     [0:2];
  wire [         1:0] uci_rm_type  [0:2];
  wire [         7:0] uci_tri_t    [0:2];
  wire [         2:0] uci_fail;
  reg  [         2:0] uci_seen_reg;
  wire [        10:0] uci_obits    [0:2];
  wire [`PUD_E_W-1:0] uci_g        [0:2];

  assign uci_obits[0] = d_o_ack;
  assign uci_obits[1] = d_o_csi1;
  assign uci_obits[2] = d_o_csi2;
  assign uci_g[0] = d_g_ack;
  assign uci_g[1] = d_g_csi1;
  assign uci_g[2] = d_g_csi2;

  genvar uci_index;
  generate
    for (uci_index = 0; uci_index < 3; uci_index = uci_index + 1) begin : g_uci
      pud_fe_uci u_uci (
          .clk      (clk),
          .rst_n    (rst_n),
          .start    (state_reg == ST_TB_SIZE),
          .obits    (uci_obits[uci_index]),
          .g        (uci_g[uci_index]),
          .done     (uci_done[uci_index]),
          .mode     (uci_mode[uci_index]),
          .two_seg  (uci_two_seg[uci_index]),
          .nlog2    (uci_nlog2[uci_index]),
          .eseg     (uci_eseg[uci_index]),
          .rm_type  (uci_rm_type[uci_index]),
          .tri_t    (uci_tri_t[uci_index]),
          .eseg_fail(uci_fail[uci_index])
      );
    end
  endgenerate

  // Basic checks
  wire qm_ok = (d_qm == 4'd1) || (d_qm == 4'd2) || (d_qm == 4'd4) || (d_qm == 4'd6) || (d_qm == 4'd8);
  wire nl_ok = (d_nl != 3'd0) && (d_nl <= 3'd4);
  wire nsym_ok = (d_nsym != 4'd0) && (d_nsym <= 4'd14);
  wire og_ok = ((d_o_ack == 11'd0) == (d_g_ack == 21'd0)) &&
      ((d_o_csi1 == 11'd0) == (d_g_csi1 == 21'd0)) && ((d_o_csi2 == 11'd0) == (d_g_csi2 == 21'd0));
  wire omax_ok = (d_o_ack <= O_MAX) && (d_o_csi1 <= O_MAX) && (d_o_csi2 <= O_MAX);
  wire gov_ok = !d_gov || ((d_min_iter != 6'd0) && (d_min_iter <= d_iter_limit));
  wire basic_ok = (d_magic == MAGIC) && qm_ok && nl_ok && nsym_ok && (d_iter_limit != 6'd0) &&
      !plan_fail_reg && og_ok && omax_ok && gov_ok;

  // Graph constants
  wire [13:0] kcb = d_bg ? 14'd3840 : 14'd8448;
  wire [3:0] kb = d_bg ? ((b_reg > 22'd640) ? 4'd10 : (b_reg > 22'd560) ? 4'd9 :
                          (b_reg > 22'd192) ? 4'd8 : 4'd6) : 4'd0;
  wire [4:0] kb_div = d_bg ? {1'b0, kb} : 5'd22;
  wire [6:0] columns_info = d_bg ? 7'd10 : 7'd22;
  wire [6:0] columns_total = d_bg ? 7'd50 : 7'd66;
  wire [`PUD_ROWS_W-1:0] rows_max = d_bg ? 6'd42 : 6'd46;
  wire [5:0] rv_m = d_bg ? ((d_rv == 2'd1) ? 6'd13 : (d_rv == 2'd2) ? 6'd25 : 6'd43) :
                           ((d_rv == 2'd1) ? 6'd17 : (d_rv == 2'd2) ? 6'd33 : 6'd56);

  // The RV factor of k0 is registered, because BG and RV settle in the header
  // load long before ST_NFLEN and d_bg fans out to most of the graph constants.
  reg [5:0] rv_m_reg;
  always @(posedge clk) rv_m_reg <= rv_m;

  wire [`PUD_K_W-1:0] k_full = {7'd0, columns_info} * {5'd0, zc_reg};
  wire [15:0] n_full = {9'd0, columns_total} * {7'd0, zc_reg};
  wire [15:0] two_zc = {6'd0, zc_reg, 1'b0};

  // A circular-buffer position with the filler bits below it removed. Three
  // compares and a subtract run side by side instead of one chain, with the
  // filler end (fs + F) registered beforehand.
  function [`PUD_NCB_W-1:0] without_fillers;
    input [`PUD_NCB_W-1:0] position;
    input [`PUD_NCB_W-1:0] filler_start;
    input [`PUD_NCB_W-1:0] filler_end;
    input [`PUD_K_W-1:0] filler_count;
    begin
      if (position <= filler_start) without_fillers = position;
      else if (position > filler_end) without_fillers = position - {1'b0, filler_count};
      else without_fillers = filler_start;
    end
  endfunction

  // Highest position a transmission reaches, plus 2 Zc, from the sum k0nf + e.
  // The three outcomes use per-job terms registered earlier (ncb - 1 + 2 Zc,
  // 2 Zc - 1 and F + 2 Zc - 1), so each is one compare or one add deep.
  function [21:0] reach_end;
    input [21:0] sum;
    input [`PUD_NCB_W-1:0] nf_len;
    input [`PUD_NCB_W-1:0] filler_start;
    input [15:0] ncb_end;
    input [15:0] pad_low;
    input [15:0] pad_high;
    begin
      if (sum > {7'd0, nf_len}) reach_end = {6'd0, ncb_end};
      else if (sum <= {7'd0, filler_start}) reach_end = sum + {6'd0, pad_low};
      else reach_end = sum + {6'd0, pad_high};
    end
  endfunction

  function [`PUD_ROWS_W-1:0] row_count;
    input [21:0] column;
    input [6:0] info_columns;
    input [`PUD_ROWS_W-1:0] most;
    reg [21:0] rows;
    begin
      rows = column + 22'd1 - {15'd0, info_columns};
      if (column + 22'd1 < {15'd0, info_columns} + 22'd4) row_count = ROWS_MIN;
      else if (rows > {16'd0, most}) row_count = most;
      else row_count = rows[`PUD_ROWS_W-1:0];
    end
  endfunction

  // Process offset, a 4 x 32 product taken a cycle ahead of its add
  reg [35:0] process_offset_reg;
  always @(posedge clk) process_offset_reg <= {32'd0, d_process} * {4'd0, d_stride};

  wire [`PUD_NCB_W-1:0] k0_now = {9'd0, div_quotient[5:0]} * {6'd0, zc_reg};
  wire single_block = c_reg == 22'd1;
  wire tb_crc24 = d_a > TB_CRC24_MIN[20:0] - 21'd1;

  // The first three dividends are registered a cycle ahead of their request
  // states, from the header, B and the last quotient, which are stable by then.
  // The request mux then selects registers only, to keep a shared adder off the state decode.
  reg [4:0] kb_div_reg;
  reg [21:0] seg_dividend_reg;
  reg [21:0] bprime_reg;
  reg [21:0] zmin_dividend_reg;

  always @(posedge clk) begin
    kb_div_reg <= kb_div;
    seg_dividend_reg <= {1'b0, d_a} + {8'd0, kcb} - (tb_crc24 ? 22'd1 : 22'd9);
    bprime_reg <= b_reg + (div_quotient * 22'd24);
    zmin_dividend_reg <= {8'd0, single_block ? b_reg[`PUD_K_W-1:0] : div_quotient[`PUD_K_W-1:0]} +
        {17'd0, kb_div_reg} - 22'd1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= ST_IDLE;
      fail_reg         <= 1'b0;
      uci_seen_reg     <= 3'd0;
      split_wanted_reg <= 1'b0;
      split_seen_reg   <= 1'b0;
    end else begin
      uci_seen_reg <= uci_seen_reg | uci_done;
      if (split_start) split_wanted_reg <= 1'b1;
      if (split_done && split_wanted_reg) split_seen_reg <= 1'b1;
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg        <= ST_LOAD;
            fail_reg         <= 1'b0;
            uci_seen_reg     <= 3'd0;
            split_wanted_reg <= 1'b0;
            split_seen_reg   <= 1'b0;
          end
        end
        ST_LOAD: if (load_beat_reg == LAST_HEADER_BEAT) state_reg <= ST_LOAD_LAST;
        ST_LOAD_LAST: state_reg <= ST_TB_SIZE;
        ST_TB_SIZE: state_reg <= ST_CHECK;
        ST_CHECK: begin
          if (!basic_ok) fail_reg <= 1'b1;
          if (!basic_ok || axi_error_reg || !job_ulsch) state_reg <= ST_UCI_WAIT;
          else if (b_reg > {8'd0, kcb}) state_reg <= ST_SEG_WAIT;
          else state_reg <= ST_BPRIME;
        end
        ST_SEG_WAIT: if (div_done) state_reg <= ST_BPRIME;
        ST_BPRIME: begin
          if (c_reg > 22'd255) begin
            fail_reg  <= 1'b1;
            state_reg <= ST_UCI_WAIT;
          end else if (single_block) begin
            state_reg <= ST_ZMIN;
          end else begin
            state_reg <= ST_KP_WAIT;
          end
        end
        ST_KP_WAIT: begin
          if (div_done) begin
            if (div_remainder != {DIVISOR_W{1'b0}}) begin
              fail_reg  <= 1'b1;
              state_reg <= ST_UCI_WAIT;
            end else begin
              state_reg <= ST_ZMIN;
            end
          end
        end
        ST_ZMIN: state_reg <= ST_ZMIN_WAIT;
        ST_ZMIN_WAIT: if (div_done) state_reg <= ST_LIFT_WAIT;
        ST_LIFT_WAIT: state_reg <= ST_LIFT;
        ST_LIFT: begin
          if (!lift_found) begin
            fail_reg  <= 1'b1;
            state_reg <= ST_UCI_WAIT;
          end else begin
            state_reg <= ST_GEOM;
          end
        end
        ST_GEOM: state_reg <= ST_NFLEN;
        ST_NFLEN: state_reg <= (d_rv == 2'd0) ? ST_K0NF : ST_K0;
        ST_K0: state_reg <= ST_K0_WAIT;
        ST_K0_WAIT: if (div_done) state_reg <= ST_K0NF;
        ST_K0NF: state_reg <= ST_ROWS_START;
        ST_ROWS_START: if (split_seen_reg) state_reg <= ST_ROWS_ISSUE;
        ST_ROWS_ISSUE: state_reg <= ST_ROWS_WAIT;
        ST_ROWS_WAIT: if (div_done) state_reg <= ST_ADDR;
        ST_ADDR: state_reg <= ST_UCI_WAIT;
        ST_UCI_WAIT: begin
          if (&uci_seen_reg) begin
            if (|uci_fail) fail_reg <= 1'b1;
            state_reg <= ST_PUSH;
          end
        end
        ST_PUSH: if (push_ready) state_reg <= ST_IDLE;
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  // Main divider requests
  always @(*) begin
    div_start    = 1'b0;
    div_steps    = STEPS_C;
    div_dividend = {DIVIDEND_W{1'b0}};
    div_divisor  = {DIVISOR_W{1'b0}};
    case (state_reg)
      ST_CHECK: begin
        div_start    = basic_ok && !axi_error_reg && job_ulsch && (b_reg > {8'd0, kcb});
        div_dividend = seg_dividend_reg;
        div_divisor  = {2'd0, kcb} - 16'd24;
      end
      ST_BPRIME: begin
        div_start    = (c_reg <= 22'd255) && !single_block;
        div_steps    = STEPS_KP;
        div_dividend = bprime_reg;
        div_divisor  = {8'd0, c_reg[7:0]};
      end
      ST_ZMIN: begin
        div_start    = 1'b1;
        div_steps    = STEPS_ZMIN;
        div_dividend = zmin_dividend_reg;
        div_divisor  = {11'd0, kb_div_reg};
      end
      ST_K0: begin
        div_start    = 1'b1;
        div_steps    = STEPS_K0;
        div_dividend = {1'b0, k0_scaled_reg};
        div_divisor  = n_full;
      end
      ST_ROWS_ISSUE: begin
        div_start = 1'b1;
        div_steps = STEPS_COLUMN;
        div_dividend =
            reach_end(reach_sum0_reg, nf_len_reg, fs_reg, ncb_end_reg, pad_low_reg, pad_high_reg);
        div_divisor = {7'd0, zc_reg};
      end
      default: ;
    endcase
  end

  // Split divider requests. G / (NL QM) is the plan's UL-SCH RE sum, which the totals check ties to G.
  always @(*) begin
    split_start    = 1'b0;
    split_steps    = STEPS_QD;
    split_dividend = {DIVIDEND_W{1'b0}};
    split_divisor  = {DIVISOR_W{1'b0}};
    case (state_reg)
      ST_BPRIME: begin
        split_start    = c_reg <= 22'd255;
        split_dividend = {6'd0, ulsch_res_reg};
        split_divisor  = {8'd0, c_reg[7:0]};
      end
      ST_ROWS_ISSUE: begin
        split_start = 1'b1;
        split_steps = STEPS_COLUMN;
        split_dividend =
            reach_end(reach_sum1_reg, nf_len_reg, fs_reg, ncb_end_reg, pad_low_reg, pad_high_reg);
        split_divisor = {7'd0, zc_reg};
      end
      default: ;
    endcase
  end

  always @(posedge clk) begin
    case (state_reg)
      ST_TB_SIZE: begin
        b_reg <= {1'b0, d_a} + (tb_crc24 ? 22'd24 : 22'd16);
        c_reg <= 22'd1;
      end
      ST_SEG_WAIT:  if (div_done) c_reg <= div_quotient;
      ST_BPRIME:    kp_reg <= b_reg[`PUD_K_W-1:0];
      ST_KP_WAIT:   if (div_done) kp_reg <= div_quotient[`PUD_K_W-1:0];
      ST_ZMIN_WAIT: if (div_done) zmin_reg <= div_quotient[10:0];
      ST_LIFT: begin
        zc_reg  <= lift_zc;
        ils_reg <= lift_ils;
      end
      ST_GEOM: begin
        ncb_reg <= ((d_nref != {`PUD_NCB_W{1'b0}}) && ({1'b0, d_nref} < n_full)) ? d_nref :
                   n_full[`PUD_NCB_W-1:0];
        fs_reg <= {1'b0, kp_reg} - two_zc[`PUD_NCB_W-1:0];
        fend_reg <= {1'b0, k_full} - two_zc[`PUD_NCB_W-1:0];
        f_reg <= k_full - kp_reg;
      end
      ST_NFLEN: begin
        nf_len_reg    <= without_fillers(ncb_reg, fs_reg, fend_reg, f_reg);
        k0_reg        <= {`PUD_NCB_W{1'b0}};
        k0_scaled_reg <= {15'd0, rv_m_reg} * {6'd0, ncb_reg};
        ncb_end_reg   <= {1'b0, ncb_reg} + two_zc - 16'd1;
        pad_low_reg   <= two_zc - 16'd1;
        pad_high_reg  <= {2'd0, f_reg} + two_zc - 16'd1;
      end
      ST_K0_WAIT:   if (div_done) k0_reg <= k0_now;
      ST_K0NF:      k0nf_reg <= without_fillers(k0_reg, fs_reg, fend_reg, f_reg);
      ST_ROWS_START: begin
        reach_sum0_reg <= {7'd0, k0nf_reg} + {1'b0, e0_reg};
        reach_sum1_reg <= {7'd0, k0nf_reg} + {1'b0, e1_reg};
      end
      ST_ROWS_WAIT: begin
        if (div_done) begin
          rows0_reg <= d_combine ? rows_max : (e0_reg == {`PUD_E_W{1'b0}}) ? ROWS_MIN : row_count(
              div_quotient, columns_info, rows_max
          );
          rows1_reg <= d_combine ? rows_max : (e1_reg == {`PUD_E_W{1'b0}}) ? ROWS_MIN : row_count(
              split_quotient, columns_info, rows_max
          );
        end
      end
      ST_ADDR:      addr_reg <= d_harq_base + {4'd0, process_offset_reg};
      default:      ;
    endcase

    // E split, once per job while the main chain runs. A division left over
    // from a rejected job is ignored, because only a request of this job sets split_wanted_reg.
    if (split_done && split_wanted_reg && !split_seen_reg) begin
      e0_reg <= times_lpr(
          split_quotient[`PUD_E_W-1:0], lpr_high_shift_reg, lpr_low_shift_reg, lpr_low_en_reg
      );
      e1_reg <= times_lpr(
          split_quotient[`PUD_E_W-1:0] + {20'd0, split_remainder != 16'd0},
          lpr_high_shift_reg,
          lpr_low_shift_reg,
          lpr_low_en_reg
      );
      erow0_reg <= split_quotient[17:0] * {15'd0, d_nl};
      erow1_reg <= (split_quotient[17:0] + {17'd0, split_remainder != 16'd0}) * {15'd0, d_nl};
      c_e0_reg <= c_reg[7:0] - split_remainder[7:0];
    end
  end

  // Records
  wire accept = !fail_reg && !axi_error_reg;
  wire [`PUD_SLOT_W-1:0] rec_slot = slot_reg;

  reg [`PUD_IJOB_W-1:0] ijob_rec;
  always @(*) begin
    ijob_rec = {`PUD_IJOB_W{1'b0}};
    ijob_rec[`PUD_IJOB_SLOT] = rec_slot;
    ijob_rec[`PUD_IJOB_TAG] = d_tag;
    if (accept) begin
      ijob_rec[`PUD_IJOB_CINIT]      = {d_rnti, 15'd0} + {21'd0, d_nid};
      ijob_rec[`PUD_IJOB_BYPASS]     = d_bypass;
      ijob_rec[`PUD_IJOB_PART1]      = d_part1;
      ijob_rec[`PUD_IJOB_ULSCH]      = job_ulsch;
      ijob_rec[`PUD_IJOB_ACK_SMALL]  = d_o_ack <= 11'd2;
      ijob_rec[`PUD_IJOB_QM]         = d_qm;
      ijob_rec[`PUD_IJOB_NL]         = d_nl;
      ijob_rec[`PUD_IJOB_NSYM]       = d_nsym;
      ijob_rec[`PUD_IJOB_LLR_PER_RE] = lpr_reg;
      ijob_rec[`PUD_IJOB_TOTAL_LLR]  = total_llr_reg;
    end else begin
      ijob_rec[`PUD_IJOB_DRAIN] = 1'b1;
    end
  end

  reg [`PUD_UJOB_W-1:0] ujob_rec[0:2];
  integer class_index;
  always @(*) begin
    for (class_index = 0; class_index < 3; class_index = class_index + 1) begin
      ujob_rec[class_index]                    = {`PUD_UJOB_W{1'b0}};
      ujob_rec[class_index][`PUD_UJOB_SLOT]    = rec_slot;
      ujob_rec[class_index][`PUD_UJOB_TAG]     = d_tag;
      ujob_rec[class_index][`PUD_UJOB_MODE]    = uci_mode[class_index];
      ujob_rec[class_index][`PUD_UJOB_OBITS]   = uci_obits[class_index];
      ujob_rec[class_index][`PUD_UJOB_ETOTAL]  = uci_g[class_index];
      ujob_rec[class_index][`PUD_UJOB_TWO_SEG] = uci_two_seg[class_index];
      ujob_rec[class_index][`PUD_UJOB_NLOG2]   = uci_nlog2[class_index];
      ujob_rec[class_index][`PUD_UJOB_ESEG]    = uci_eseg[class_index];
      ujob_rec[class_index][`PUD_UJOB_RM_TYPE] = uci_rm_type[class_index];
      ujob_rec[class_index][`PUD_UJOB_TRI_T]   = uci_tri_t[class_index];
      ujob_rec[class_index][`PUD_UJOB_QM]      = d_qm;
    end
    // A part-1 pass drops CSI part 2
    ujob_rec[2][`PUD_UJOB_DROP] = d_part1;
  end

  wire [`PUD_NLINES_W-1:0] nlines_value = nf_len_reg[14:5] + {9'd0, nf_len_reg[4:0] != 5'd0};

  reg  [  `PUD_LJOB_W-1:0] ljob_rec;
  always @(*) begin
    ljob_rec                   = {`PUD_LJOB_W{1'b0}};
    ljob_rec[`PUD_LJOB_SLOT]   = rec_slot;
    ljob_rec[`PUD_LJOB_QM]     = d_qm;
    ljob_rec[`PUD_LJOB_C]      = c_reg[7:0];
    ljob_rec[`PUD_LJOB_E0]     = e0_reg;
    ljob_rec[`PUD_LJOB_E1]     = e1_reg;
    ljob_rec[`PUD_LJOB_C_E0]   = c_e0_reg;
    ljob_rec[`PUD_LJOB_EROW0]  = erow0_reg;
    ljob_rec[`PUD_LJOB_EROW1]  = erow1_reg;
    ljob_rec[`PUD_LJOB_K0NF]   = k0nf_reg;
    ljob_rec[`PUD_LJOB_NF_LEN] = nf_len_reg;
    ljob_rec[`PUD_LJOB_NLINES] = nlines_value;
  end

  reg [`PUD_ECMD_W-1:0] ecmd_rec;
  always @(*) begin
    ecmd_rec = {`PUD_ECMD_W{1'b0}};
    ecmd_rec[`PUD_ECMD_SLOT] = rec_slot;
    ecmd_rec[`PUD_ECMD_C] = c_reg[7:0];
    ecmd_rec[`PUD_ECMD_BG] = d_bg;
    ecmd_rec[`PUD_ECMD_ILS] = ils_reg;
    ecmd_rec[`PUD_ECMD_ZC] = zc_reg;
    ecmd_rec[`PUD_ECMD_KP] = kp_reg;
    ecmd_rec[`PUD_ECMD_F] = f_reg;
    ecmd_rec[`PUD_ECMD_NF_LEN] = nf_len_reg;
    ecmd_rec[`PUD_ECMD_ITER_LIMIT] = d_iter_limit;
    ecmd_rec[`PUD_ECMD_OFFSET] = d_offset;
    ecmd_rec[`PUD_ECMD_ES_SYN] = d_es_syn;
    ecmd_rec[`PUD_ECMD_ES_CRC] = d_es_crc;
    ecmd_rec[`PUD_ECMD_CRC_SEL]     = (c_reg != 22'd1) ? `PUD_CRC_24B :
                                      (d_a >= TB_CRC24_MIN[20:0]) ? `PUD_CRC_24A : `PUD_CRC_16;
    ecmd_rec[`PUD_ECMD_A] = d_a;
    ecmd_rec[`PUD_ECMD_TAG] = d_tag;
    ecmd_rec[`PUD_ECMD_GOV] = d_gov;
    ecmd_rec[`PUD_ECMD_CBS] = d_cbs;
    ecmd_rec[`PUD_ECMD_SOFT] = d_soft;
    if (d_gov) begin
      ecmd_rec[`PUD_ECMD_MIN_ITER] = d_min_iter;
      ecmd_rec[`PUD_ECMD_DEADLINE] = d_deadline;
    end
  end

  reg [`PUD_ERR_W-1:0] flags;
  always @(*) begin
    flags = {`PUD_ERR_W{1'b0}};
    if (axi_error_reg) flags[`PUD_ERR_DESC_AXI] = 1'b1;
    else if (fail_reg) flags[`PUD_ERR_DESC] = 1'b1;
  end

  assign busy = state_reg != ST_IDLE;
  assign push_valid = state_reg == ST_PUSH;
  assign accepted = accept;
  assign has_ulsch = accept && job_ulsch;
  assign ijob = ijob_rec;
  assign ujob_ack = ujob_rec[0];
  assign ujob_csi1 = ujob_rec[1];
  assign ujob_csi2 = ujob_rec[2];
  assign ljob = ljob_rec;
  assign ecmd_template = ecmd_rec;
  assign rows0 = rows0_reg;
  assign rows1 = rows1_reg;
  assign c_e0 = c_e0_reg;
  assign harq_addr = addr_reg;
  assign nlines = nlines_value;
  assign combine = d_combine;
  assign harq4 = d_harq4;
  assign code_blocks = c_reg[7:0];
  assign nsym = d_nsym;
  assign slot = slot_reg;
  assign tag = d_tag;
  assign part1 = d_part1;
  assign err_flags = flags;
  assign expect_parts = accept ? {d_soft && job_ulsch, job_ulsch, (d_o_csi2 != 11'd0) && !d_part1,
                                  d_o_csi1 != 11'd0, d_o_ack != 11'd0} : 5'd0;

endmodule
