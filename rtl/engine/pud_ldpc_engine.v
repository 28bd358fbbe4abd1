// Layered offset min-sum LDPC decoder engine
//
// A block is loaded from the channel buffer into the APP memory, and then a
// read stream and a write stream run one circulant per cycle without a stall.
// The read stream rotates each column, feeds the row's min finder and queues
// the edge. Eleven cycles after a layer's last read its writes start, each
// re-reading its column, adding the rotated-back message difference and
// writing the sum. Every in-flight write is forwarded into both streams, so a
// write is seen by every read issued after it.
`include "pud_defs.vh"

module pud_ldpc_engine #(
    parameter Z_LANES = `PUD_Z_LANES
) (
    input wire clk,
    input wire rst_n,

    // Block commands
    input  wire                   s_cmd_valid,
    output wire                   s_cmd_ready,
    input  wire [`PUD_ECMD_W-1:0] s_cmd_data,

    // Channel lines
    input  wire                   s_ld_valid,
    output wire                   s_ld_ready,
    input  wire [`PUD_LINE_W-1:0] s_ld_data,
    input  wire                   s_ld_last,

    // Decoded blocks
    output wire                   m_dec_valid,
    input  wire                   m_dec_ready,
    output wire [ `PUD_DEC_W-1:0] m_dec_data,
    output wire                   m_dec_last,
    output wire [`PUD_DHDR_W-1:0] m_dec_hdr,

    // Control and statistics
    input  wire                   quiesce,
    output wire                   idle,
    output wire                   stat_valid,
    output wire [`PUD_ITER_W-1:0] stat_iters,
    output wire [           15:0] stat_cycles
);

  localparam ZC_W = $clog2(Z_LANES + 1);
  localparam APP_W = 10;
  localparam DIFF_W = 9;
  localparam APP_VEC = Z_LANES * APP_W;
  localparam DIFF_VEC = Z_LANES * DIFF_W;
  localparam ROW_W = 20;
  localparam ROW_VEC = Z_LANES * ROW_W;
  localparam QUEUE_W = 2 * Z_LANES + 7 + ZC_W + 5;
  localparam [APP_W-1:0] APP_MAX = 10'sd511;
  localparam [APP_W-1:0] APP_MIN = -10'sd511;

  localparam S_IDLE = 2'd0;
  localparam S_LOAD = 2'd1;
  localparam S_DECODE = 2'd2;
  localparam S_OUTPUT = 2'd3;

  integer lane;

  // Command queue
  wire cmd_valid;
  wire cmd_pop;
  wire s_cmd_ready_raw;
  wire [`PUD_ECMD_W-1:0] cmd_head;

  pud_fifo #(
      .WIDTH(`PUD_ECMD_W),
      .DEPTH(2)
  ) u_cmd_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_cmd_valid && !quiesce),
      .s_ready(s_cmd_ready_raw),
      .s_data (s_cmd_data),
      .m_valid(cmd_valid),
      .m_ready(cmd_pop),
      .m_data (cmd_head),
      // verilator lint_off PINCONNECTEMPTY
      .level  ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign s_cmd_ready = s_cmd_ready_raw && !quiesce;

  // Channel buffer
  wire chbuf_busy;
  wire chbuf_done;
  wire chbuf_full;
  wire [6:0] chbuf_columns;
  wire chbuf_release;
  wire chbuf_rd_en;
  wire [6:0] chbuf_rd_addr;
  wire [Z_LANES*8-1:0] chbuf_rd_data;

  pud_ldpc_chbuf #(
      .Z_LANES(Z_LANES),
      .ZC_W   (ZC_W)
  ) u_chbuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (cmd_valid && !chbuf_busy),
      .zc            (cmd_head[`PUD_ECMD_ZC]),
      .kp            (cmd_head[`PUD_ECMD_KP]),
      .f             (cmd_head[`PUD_ECMD_F]),
      .nf_len        (cmd_head[`PUD_ECMD_NF_LEN]),
      .busy          (chbuf_busy),
      .done          (chbuf_done),
      .s_ld_valid    (s_ld_valid),
      .s_ld_ready    (s_ld_ready),
      .s_ld_data     (s_ld_data),
      .s_ld_last     (s_ld_last),
      .full          (chbuf_full),
      .columns       (chbuf_columns),
      .release_buffer(chbuf_release),
      .rd_en         (chbuf_rd_en),
      .rd_addr       (chbuf_rd_addr),
      .rd_data       (chbuf_rd_data)
  );

  // The command leaves the queue when its lines are in
  reg [`PUD_ECMD_W-1:0] loaded_cmd_reg;
  assign cmd_pop = chbuf_done;

  always @(posedge clk) begin
    if (chbuf_done) loaded_cmd_reg <= cmd_head;
  end

  // Block state
  reg [1:0] state_reg;
  // F and NF_LEN of the held command are only used by the channel buffer
  // verilator lint_off UNUSEDSIGNAL
  reg [`PUD_ECMD_W-1:0] cmd_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg [6:0] load_count_reg;
  reg [6:0] columns_reg;

  wire bg = cmd_reg[`PUD_ECMD_BG];
  wire [2:0] ils = cmd_reg[`PUD_ECMD_ILS];
  wire [ZC_W-1:0] zc = cmd_reg[`PUD_ECMD_ZC];
  wire [13:0] kp = cmd_reg[`PUD_ECMD_KP];
  wire [5:0] rows = cmd_reg[`PUD_ECMD_ROWS];
  wire [5:0] iter_limit = cmd_reg[`PUD_ECMD_ITER_LIMIT];
  wire [3:0] offset = cmd_reg[`PUD_ECMD_OFFSET];
  wire [6:0] ncols = (bg == `PUD_BG1) ? 7'd68 : 7'd52;
  wire [5:0] nlayers = (bg == `PUD_BG1) ? 6'd46 : 6'd42;
  wire [4:0] kb = (bg == `PUD_BG1) ? 5'd22 : 5'd10;
  // verilator lint_off UNUSEDSIGNAL
  wire [14:0] k_full = kb * zc;
  // verilator lint_on UNUSEDSIGNAL

  reg [3:0] zc_odd_reg;
  reg [3:0] zc_tz_reg;

  wire start_load = (state_reg == S_IDLE) && chbuf_full;

  // Load end and hard-decision clear, decoded a cycle early
  // Both fan out widely (the decode control and every hard-decision flop), so
  // they come from their own registers and not from the load count.
  reg load_done_reg;
  reg hard_clear_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_done_reg  <= 1'b0;
      hard_clear_reg <= 1'b0;
    end else begin
      load_done_reg  <= (state_reg == S_LOAD) && (load_count_reg == ncols + 7'd1);
      hard_clear_reg <= start_load;
    end
  end

  wire load_done = load_done_reg;
  assign chbuf_release = load_done;

  // Zc = odd x 2^tz
  reg [3:0] tz_next;
  reg [ZC_W-1:0] odd_next;
  always @* begin
    tz_next  = 4'd0;
    odd_next = loaded_cmd_reg[`PUD_ECMD_ZC];
    for (lane = 0; lane < 8; lane = lane + 1) begin
      if (odd_next[0] == 1'b0 && odd_next != 0) begin
        odd_next = odd_next >> 1;
        tz_next  = tz_next + 4'd1;
      end
    end
  end

  // APP memory, two copies written together
  wire app_a_rd_en;
  wire [6:0] app_a_rd_addr;
  wire [APP_VEC-1:0] app_a_rd_data;
  wire app_b_rd_en;
  wire [6:0] app_b_rd_addr;
  wire [APP_VEC-1:0] app_b_rd_data;
  reg app_wr_en;
  reg [6:0] app_wr_addr;
  reg [APP_VEC-1:0] app_wr_data;

  pud_ram_1r1w #(
      .DEPTH(68),
      .WIDTH(APP_VEC)
  ) u_app_a (
      .clk    (clk),
      .wr_en  (app_wr_en),
      .wr_addr(app_wr_addr),
      .wr_data(app_wr_data),
      .rd_en  (app_a_rd_en),
      .rd_addr(app_a_rd_addr),
      .rd_data(app_a_rd_data)
  );

  pud_ram_1r1w #(
      .DEPTH(68),
      .WIDTH(APP_VEC)
  ) u_app_b (
      .clk    (clk),
      .wr_en  (app_wr_en),
      .wr_addr(app_wr_addr),
      .wr_data(app_wr_data),
      .rd_en  (app_b_rd_en),
      .rd_addr(app_b_rd_addr),
      .rd_data(app_b_rd_data)
  );

  // Load
  // Column c is read at count c, formed at c + 1 and written at c + 2.
  reg load_col_valid_reg;
  reg load_write_reg;
  reg [6:0] load_col_reg;
  reg [14:0] load_base_reg;
  reg [14:0] load_base_d_reg;
  reg [APP_VEC-1:0] load_value;

  // Channel buffer address
  // A copy of the load count drives the buffer address alone, because its
  // read mux loads that net far more than the load control can afford.
  reg [6:0] load_addr_reg;
  reg load_read_reg;

  always @(posedge clk) begin
    if (start_load) load_addr_reg <= 7'd0;
    else if (state_reg == S_LOAD) load_addr_reg <= load_addr_reg + 7'd1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      load_read_reg <= 1'b0;
    end else begin
      load_read_reg <= start_load || ((state_reg == S_LOAD) && (load_count_reg < ncols - 7'd1));
    end
  end

  assign chbuf_rd_en   = load_read_reg;
  assign chbuf_rd_addr = load_addr_reg;

  // Filler lanes of this column lie in [filler_low, filler_high)
  reg [ZC_W-1:0] filler_low;
  reg [ZC_W-1:0] filler_high;
  reg [14:0] load_next_base_reg;

  // Per-lane load selects
  // The selects are registered a cycle ahead of the channel data so that
  // neither the command fields nor the column count fan out into the write mux.
  reg [Z_LANES-1:0] load_live_reg;
  reg [Z_LANES-1:0] load_filler_reg;
  reg load_punct_reg;
  reg load_beyond_reg;

  always @(posedge clk) begin
    if (start_load) load_next_base_reg <= {{(15 - ZC_W) {1'b0}}, loaded_cmd_reg[`PUD_ECMD_ZC]};
    else if (state_reg == S_LOAD)
      load_next_base_reg <= load_next_base_reg + {{(15 - ZC_W) {1'b0}}, zc};
    filler_low      <= hd_limit(load_next_base_reg, kp, zc);
    filler_high     <= hd_limit(load_next_base_reg, k_full[13:0], zc);
    load_punct_reg  <= load_count_reg < 7'd2;
    load_beyond_reg <= load_count_reg >= columns_reg;
    for (lane = 0; lane < Z_LANES; lane = lane + 1) begin
      load_live_reg[lane]   <= lane < zc;
      load_filler_reg[lane] <= lane >= filler_low && lane < filler_high;
    end
  end

  always @* begin
    for (lane = 0; lane < Z_LANES; lane = lane + 1) begin
      if (!load_live_reg[lane] || load_punct_reg) begin
        load_value[lane*APP_W+:APP_W] = {APP_W{1'b0}};
      end else if (load_filler_reg[lane]) begin
        load_value[lane*APP_W+:APP_W] = APP_MAX;
      end else if (load_beyond_reg) begin
        load_value[lane*APP_W+:APP_W] = {APP_W{1'b0}};
      end else begin
        load_value[lane*APP_W+:APP_W] = {
          {(APP_W - 8) {chbuf_rd_data[lane*8+7]}}, chbuf_rd_data[lane*8+:8]
        };
      end
    end
  end

  // Hard-decision limit per systematic column: lanes at or above it are 0
  reg [ZC_W-1:0] hd_limit_reg[0:21];

  function [ZC_W-1:0] hd_limit;
    input [14:0] base;
    input [13:0] kp_value;
    input [ZC_W-1:0] zc_value;
    begin
      if (base >= {1'b0, kp_value}) hd_limit = {ZC_W{1'b0}};
      else if ({1'b0, kp_value} - base >= {{(15 - ZC_W) {1'b0}}, zc_value}) hd_limit = zc_value;
      else hd_limit = kp_value[ZC_W-1:0] - base[ZC_W-1:0];
    end
  endfunction

  // Active layers
  reg [5:0] act_row_reg[0:45];
  reg [8:0] act_entry_reg[0:45];
  reg [4:0] act_count_reg[0:45];
  reg [4:0] act_degree_reg[0:45];
  reg [5:0] act_total_reg;

  wire [5:0] layer_rom_row;
  wire [8:0] layer_rom_entry;
  wire [4:0] layer_rom_count;
  // The layer ROM also gives the first edge index, which the load does not need
  // verilator lint_off UNUSEDSIGNAL
  wire [8:0] layer_rom_edge;
  // verilator lint_on UNUSEDSIGNAL
  wire [4:0] layer_rom_degree;

  reg list_take_reg;
  reg [45:0] act_slot_reg;
  reg [5:0] list_row_reg;
  reg [8:0] list_entry_reg;
  reg [4:0] list_count_reg;
  reg [4:0] list_degree_reg;

  pud_bg_layer_rom u_layer_rom (
      .bg        (bg),
      .addr      (load_count_reg[5:0]),
      .row       (layer_rom_row),
      .entry     (layer_rom_entry),
      .count     (layer_rom_count),
      .edge_index(layer_rom_edge),
      .degree    (layer_rom_degree)
  );

  // CRC check
  reg crc_start;
  reg crc_col_valid;
  reg [Z_LANES-1:0] crc_col_data;
  wire crc_pass;

  pud_ldpc_crc #(
      .Z_LANES(Z_LANES)
  ) u_crc (
      .clk(clk),
      .rst_n(rst_n),
      .init(start_load),
      .crc_sel  ((loaded_cmd_reg[`PUD_ECMD_C] > 8'd1) ? `PUD_CRC_24B :
                 loaded_cmd_reg[`PUD_ECMD_CRC_SEL]),
      .zc(loaded_cmd_reg[`PUD_ECMD_ZC]),
      .start(crc_start),
      .col_valid(crc_col_valid),
      .col_data(crc_col_data),
      .pass(crc_pass)
  );

  // Decode control
  reg decoding_reg;
  reg flush;
  reg [15:0] cycles_reg;

  // Read sequencer: active layer, entry in layer, iteration
  reg fa_run_reg;
  reg [5:0] fa_ai_reg;
  reg [4:0] fa_e_reg;
  reg [5:0] fa_iter_reg;

  wire fa_last_entry = (fa_e_reg == act_count_reg[fa_ai_reg] - 5'd1);
  wire fa_last_layer = (fa_ai_reg == act_total_reg - 6'd1);

  reg fb_valid_reg;
  reg [8:0] fb_addr_reg;
  reg [5:0] fb_row_reg;
  reg [4:0] fb_degree_reg;
  reg [5:0] fb_iter_reg;
  reg fb_iter_first_slot_reg;
  reg fb_iter_last_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      fa_run_reg   <= 1'b0;
      fb_valid_reg <= 1'b0;
    end else begin
      if (load_done) begin
        fa_run_reg  <= 1'b1;
        fa_ai_reg   <= 6'd0;
        fa_e_reg    <= 5'd0;
        fa_iter_reg <= 6'd0;
      end else if (fa_run_reg) begin
        if (fa_last_entry) begin
          fa_e_reg <= 5'd0;
          if (fa_last_layer) begin
            fa_ai_reg   <= 6'd0;
            fa_iter_reg <= fa_iter_reg + 6'd1;
            if (fa_iter_reg + 6'd1 == iter_limit) fa_run_reg <= 1'b0;
          end else begin
            fa_ai_reg <= fa_ai_reg + 6'd1;
          end
        end else begin
          fa_e_reg <= fa_e_reg + 5'd1;
        end
      end
      fb_valid_reg <= fa_run_reg;
    end
    fb_addr_reg            <= act_entry_reg[fa_ai_reg] + {4'd0, fa_e_reg};
    fb_row_reg             <= act_row_reg[fa_ai_reg];
    fb_degree_reg          <= act_degree_reg[fa_ai_reg];
    fb_iter_reg            <= fa_iter_reg;
    fb_iter_first_slot_reg <= (fa_ai_reg == 6'd0) && (fa_e_reg == 5'd0);
    fb_iter_last_reg       <= fa_last_layer;
  end

  // Entry ROM
  wire rom_idle;
  wire [6:0] rom_col;
  wire [4:0] rom_pos;
  wire rom_first;
  wire rom_last;
  wire [4:0] rom_write_slot;
  wire [8:0] rom_edge;
  wire [71:0] rom_shifts;

  pud_bg_entry_rom u_entry_rom (
      .bg        (bg),
      .addr      (fb_addr_reg),
      .idle      (rom_idle),
      .col       (rom_col),
      .pos       (rom_pos),
      .first     (rom_first),
      .last      (rom_last),
      .write_slot(rom_write_slot),
      .edge_index(rom_edge),
      .shifts    (rom_shifts)
  );

  // Slot control word, carried from the ROM stage to the min finder
  localparam CTL_W = 52;
  localparam C_VALID = 0;  // real edge
  localparam C_SLOT = 1;  // any slot
  localparam C_FIRST = 2;
  localparam C_LAST = 3;
  localparam C_ITER0 = 4;
  localparam C_PAR = 5;
  localparam C_ITER_START = 6;
  localparam C_ITER_LAST = 7;
  localparam C_COL = 8;  // 7 bits
  localparam C_POS = 15;  // 5 bits
  localparam C_WSLOT = 20;  // 5 bits
  localparam C_EDGE = 25;  // 9 bits
  localparam C_ROW = 34;  // 6 bits
  localparam C_DEGREE = 40;  // 5 bits

  wire [CTL_W-1:0] fc_ctl;
  assign fc_ctl[C_VALID] = fb_valid_reg && !rom_idle;
  assign fc_ctl[C_SLOT] = fb_valid_reg;
  assign fc_ctl[C_FIRST] = rom_first;
  assign fc_ctl[C_LAST] = rom_last;
  assign fc_ctl[C_ITER0] = (fb_iter_reg == 6'd0);
  assign fc_ctl[C_PAR] = fb_iter_reg[0];
  assign fc_ctl[C_ITER_START] = fb_valid_reg && fb_iter_first_slot_reg;
  assign fc_ctl[C_ITER_LAST] = fb_iter_last_reg && rom_last;
  assign fc_ctl[C_COL+:7] = rom_col;
  assign fc_ctl[C_POS+:5] = rom_pos;
  assign fc_ctl[C_WSLOT+:5] = rom_write_slot;
  assign fc_ctl[C_EDGE+:9] = rom_edge;
  assign fc_ctl[C_ROW+:6] = fb_row_reg;
  assign fc_ctl[C_DEGREE+:5] = fb_degree_reg;
  assign fc_ctl[CTL_W-1:45] = {(CTL_W - 45) {1'b0}};

  reg [CTL_W-1:0] fc_ctl_reg;
  reg [8:0] fc_v_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) fc_ctl_reg <= {CTL_W{1'b0}};
    else fc_ctl_reg <= fc_ctl;
    fc_v_reg <= rom_shifts[ils*9+:9];
  end

  // Shift remainder, three cycles: fc_ctl_reg is slot r - 2
  wire [8:0] shift_rem;

  pud_ldpc_rem u_rem (
      .clk(clk),
      .v  (fc_v_reg),
      .odd(zc_odd_reg),
      .tz (zc_tz_reg),
      .rem(shift_rem)
  );

  // Read pipeline control, ctl_reg[d] is slot r + d
  reg [CTL_W-1:0] pre_ctl_reg;
  reg [CTL_W-1:0] ctl_reg[0:7];

  wire [CTL_W-1:0] r0 = ctl_reg[0];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pre_ctl_reg <= {CTL_W{1'b0}};
      for (lane = 0; lane < 8; lane = lane + 1) ctl_reg[lane] <= {CTL_W{1'b0}};
    end else begin
      pre_ctl_reg <= fc_ctl_reg;
      ctl_reg[0]  <= pre_ctl_reg;
      for (lane = 1; lane < 8; lane = lane + 1) ctl_reg[lane] <= ctl_reg[lane-1];
    end
  end

  // Write pipeline registers (declared early for forwarding)
  reg s2_valid_reg;
  reg [6:0] s2_col_reg;
  reg [APP_VEC-1:0] s2_sum_reg;
  reg s3_valid_reg;
  reg [6:0] s3_col_reg;
  reg [APP_VEC-1:0] s3_sum_reg;

  // r + 0: APP read
  // Both APP copies are read every cycle. A gated read enable fans out to
  // every tile of the copy and misses the clock before buffering, and the
  // words of idle slots are never used.
  assign app_a_rd_en   = 1'b1;
  assign app_a_rd_addr = ctl_reg[0][C_COL+:7];

  // r + 1: forwarding and forward rotation
  wire [6:0] r1_col = ctl_reg[1][C_COL+:7];
  wire [APP_VEC-1:0] r1_app = (s2_valid_reg && s2_col_reg == r1_col) ? s2_sum_reg :
                              (s3_valid_reg && s3_col_reg == r1_col) ? s3_sum_reg : app_a_rd_data;
  wire [ZC_W-1:0] r1_shift = shift_rem[ZC_W-1:0];
  wire [ZC_W-1:0] r1_shift_inv = (r1_shift == 0) ? {ZC_W{1'b0}} : zc - r1_shift;
  wire [APP_VEC-1:0] r4_app;

  pud_shift #(
      .LANES(Z_LANES),
      .WIDTH(APP_W)
  ) u_shift_fwd (
      .clk     (clk),
      .zc      (zc),
      .s       (r1_shift),
      .in_data (r1_app),
      .out_data(r4_app)
  );

  reg [ZC_W-1:0] shift_inv_reg[2:6];
  always @(posedge clk) begin
    shift_inv_reg[2] <= r1_shift_inv;
    shift_inv_reg[3] <= shift_inv_reg[2];
    shift_inv_reg[4] <= shift_inv_reg[3];
    shift_inv_reg[5] <= shift_inv_reg[4];
    shift_inv_reg[6] <= shift_inv_reg[5];
  end

  // r + 2: check row and edge sign reads
  wire [ROW_VEC-1:0] check_rd_data;
  wire [Z_LANES-1:0] sign_rd_data;
  wire check_wr_en;
  wire [5:0] check_wr_addr;
  wire [ROW_VEC-1:0] check_wr_data;

  pud_ram_1r1w #(
      .DEPTH(46),
      .WIDTH(ROW_VEC)
  ) u_check (
      .clk    (clk),
      .wr_en  (check_wr_en),
      .wr_addr(check_wr_addr),
      .wr_data(check_wr_data),
      .rd_en  (ctl_reg[2][C_VALID] && ctl_reg[2][C_FIRST]),
      .rd_addr(ctl_reg[2][C_ROW+:6]),
      .rd_data(check_rd_data)
  );

  wire [Z_LANES-1:0] r6_sign;

  pud_ram_1r1w #(
      .DEPTH(316),
      .WIDTH(Z_LANES)
  ) u_signs (
      .clk    (clk),
      .wr_en  (ctl_reg[6][C_VALID]),
      .wr_addr(ctl_reg[6][C_EDGE+:9]),
      .wr_data(r6_sign),
      .rd_en  (ctl_reg[2][C_VALID]),
      .rd_addr(ctl_reg[2][C_EDGE+:9]),
      .rd_data(sign_rd_data)
  );

  // r + 3: old message of the edge
  wire r3_iter0 = ctl_reg[3][C_ITER0];
  wire [4:0] r3_pos = ctl_reg[3][C_POS+:5];
  wire [ROW_VEC-1:0] r3_old_row = r3_iter0 ? {ROW_VEC{1'b0}} : check_rd_data;
  wire [Z_LANES-1:0] r3_old_sign = r3_iter0 ? {Z_LANES{1'b0}} : sign_rd_data;

  function [7:0] message;
    input [ROW_W-1:0] row;
    input [4:0] pos;
    input sign;
    reg [6:0] mag;
    begin
      // row = {sp, idx[4:0], m2[6:0], m1[6:0]}
      mag = (row[18:14] == pos) ? row[13:7] : row[6:0];
      message = (row[19] ^ sign) ? -{1'b0, mag} : {1'b0, mag};
    end
  endfunction

  reg [Z_LANES*8-1:0] r4_old_msg_reg;
  reg [Z_LANES-1:0] old_sign_reg[4:6];

  always @(posedge clk) begin
    for (lane = 0; lane < Z_LANES; lane = lane + 1) begin
      r4_old_msg_reg[lane*8+:8] <=
          message(r3_old_row[lane*ROW_W+:ROW_W], r3_pos, r3_old_sign[lane]);
    end
    old_sign_reg[4] <= r3_old_sign;
    old_sign_reg[5] <= old_sign_reg[4];
    old_sign_reg[6] <= old_sign_reg[5];
  end

  // Old rows in layer order, pushed at a layer's last read + 3
  localparam ROWQ_DEPTH = 8;
  reg [2:0] oldq_wr_ptr_reg;
  reg [2:0] newq_wr_ptr_reg;
  reg [2:0] rowq_rd_ptr_reg;
  reg [4:0] newq_level_reg;
  wire rowq_rd_en;
  wire [ROW_VEC-1:0] oldq_rd_data;
  wire [ROW_VEC-1:0] newq_rd_data;
  wire oldq_push = ctl_reg[3][C_VALID] && ctl_reg[3][C_LAST];

  pud_ram_1r1w #(
      .DEPTH(ROWQ_DEPTH),
      .WIDTH(ROW_VEC)
  ) u_old_rows (
      .clk    (clk),
      .wr_en  (oldq_push),
      .wr_addr(oldq_wr_ptr_reg),
      .wr_data(r3_old_row),
      .rd_en  (rowq_rd_en),
      .rd_addr(rowq_rd_ptr_reg),
      .rd_data(oldq_rd_data)
  );

  // r + 4: variable-to-check value and parity
  reg [10:0] r5_q_reg[0:Z_LANES-1];
  reg [Z_LANES-1:0] parity_reg;
  reg [1:0] layer_fail_reg;
  wire [Z_LANES-1:0] r4_hard;

  genvar g;
  generate
    for (g = 0; g < Z_LANES; g = g + 1) begin : g_q
      assign r4_hard[g] = r4_app[g*APP_W+APP_W-1];
      always @(posedge clk) begin
        r5_q_reg[g] <= {r4_app[g*APP_W+APP_W-1], r4_app[g*APP_W+:APP_W]} -
                       {{3{r4_old_msg_reg[g*8+7]}}, r4_old_msg_reg[g*8+:8]};
      end
    end
  endgenerate

  wire r4_valid = ctl_reg[4][C_VALID];
  wire [Z_LANES-1:0] r4_parity = (ctl_reg[4][C_FIRST] ? {Z_LANES{1'b0}} : parity_reg) ^ r4_hard;

  always @(posedge clk) begin
    if (r4_valid) parity_reg <= r4_parity;
  end

  // r + 5: sign and magnitude
  reg [Z_LANES-1:0] r6_sign_reg;
  reg [6:0] r6_mag_reg[0:Z_LANES-1];

  generate
    for (g = 0; g < Z_LANES; g = g + 1) begin : g_mag
      wire [10:0] q = r5_q_reg[g];
      wire [10:0] q_abs = q[10] ? -q : q;
      always @(posedge clk) begin
        r6_sign_reg[g] <= q[10];
        r6_mag_reg[g]  <= (q_abs > 11'd127) ? 7'd127 : q_abs[6:0];
      end
    end
  endgenerate

  assign r6_sign = r6_sign_reg;

  // r + 6: min finder, edge queue push
  reg [6:0] min1_reg[0:Z_LANES-1];
  reg [6:0] min2_reg[0:Z_LANES-1];
  reg [4:0] idx_reg[0:Z_LANES-1];
  reg [Z_LANES-1:0] sp_reg;
  wire r6_valid = ctl_reg[6][C_VALID];
  wire r6_first = ctl_reg[6][C_FIRST];
  wire [4:0] r6_pos = ctl_reg[6][C_POS+:5];

  generate
    for (g = 0; g < Z_LANES; g = g + 1) begin : g_min
      wire [6:0] cur1 = r6_first ? 7'd127 : min1_reg[g];
      wire [6:0] cur2 = r6_first ? 7'd127 : min2_reg[g];
      wire [6:0] mag = r6_mag_reg[g];
      always @(posedge clk) begin
        if (r6_valid) begin
          if (mag < cur1) begin
            min1_reg[g] <= mag;
            min2_reg[g] <= cur1;
            idx_reg[g]  <= r6_pos;
          end else begin
            min1_reg[g] <= cur1;
            min2_reg[g] <= (mag < cur2) ? mag : cur2;
            if (r6_first) idx_reg[g] <= 5'd0;
          end
          sp_reg[g] <= (r6_first ? 1'b0 : sp_reg[g]) ^ r6_sign_reg[g];
        end
      end
    end
  endgenerate

  reg [5:0] rq_base_reg;
  wire [5:0] queue_wr_addr = rq_base_reg + ctl_reg[6][C_WSLOT+:5];
  wire [QUEUE_W-1:0] queue_wr_data = {
    ctl_reg[6][C_POS+:5], shift_inv_reg[6], ctl_reg[6][C_COL+:7], old_sign_reg[6], r6_sign_reg
  };
  wire queue_rd_en;
  wire [5:0] queue_rd_addr;
  wire [QUEUE_W-1:0] queue_rd_data;

  pud_ram_1r1w #(
      .DEPTH(64),
      .WIDTH(QUEUE_W)
  ) u_queue (
      .clk    (clk),
      .wr_en  (r6_valid),
      .wr_addr(queue_wr_addr),
      .wr_data(queue_wr_data),
      .rd_en  (queue_rd_en),
      .rd_addr(queue_rd_addr),
      .rd_data(queue_rd_data)
  );

  always @(posedge clk) begin
    if (!rst_n || flush || load_done) rq_base_reg <= 6'd0;
    else if (r6_valid && ctl_reg[6][C_LAST]) rq_base_reg <= rq_base_reg + r6_pos + 6'd1;
  end

  // r + 7: new row of a finished layer
  wire r7_final = ctl_reg[7][C_VALID] && ctl_reg[7][C_LAST];
  reg [ROW_VEC-1:0] new_row;

  always @* begin
    for (lane = 0; lane < Z_LANES; lane = lane + 1) begin
      new_row[lane*ROW_W+:ROW_W] = {
        sp_reg[lane],
        idx_reg[lane],
        (min2_reg[lane] > {3'd0, offset}) ? min2_reg[lane] - {3'd0, offset} : 7'd0,
        (min1_reg[lane] > {3'd0, offset}) ? min1_reg[lane] - {3'd0, offset} : 7'd0
      };
    end
  end

  assign check_wr_en   = r7_final;
  assign check_wr_addr = ctl_reg[7][C_ROW+:6];
  assign check_wr_data = new_row;

  pud_ram_1r1w #(
      .DEPTH(ROWQ_DEPTH),
      .WIDTH(ROW_VEC)
  ) u_new_rows (
      .clk    (clk),
      .wr_en  (r7_final),
      .wr_addr(newq_wr_ptr_reg),
      .wr_data(new_row),
      .rd_en  (rowq_rd_en),
      .rd_addr(rowq_rd_ptr_reg),
      .rd_data(newq_rd_data)
  );

  // Write sequencer, one cycle ahead of the launch
  reg wv_run_reg;
  reg [5:0] wv_ai_reg;
  reg [4:0] wv_j_reg;
  reg [5:0] wv_iter_reg;
  reg [5:0] wq_base_reg;

  wire [4:0] wv_degree = act_degree_reg[wv_ai_reg];
  wire wv_layer_start = (wv_j_reg == 5'd0);
  wire wv_go = wv_run_reg && (!wv_layer_start || newq_level_reg != 0);
  wire wv_layer_end = (wv_j_reg == wv_degree - 5'd1);
  wire wv_iter_end = wv_layer_end && (wv_ai_reg == act_total_reg - 6'd1);

  assign rowq_rd_en = wv_go && wv_layer_start;
  assign queue_rd_en = wv_go;
  assign queue_rd_addr = wq_base_reg + wv_j_reg;

  always @(posedge clk) begin
    if (!rst_n || flush || load_done) begin
      wv_run_reg      <= load_done;
      wv_ai_reg       <= 6'd0;
      wv_j_reg        <= 5'd0;
      wv_iter_reg     <= 6'd0;
      wq_base_reg     <= 6'd0;
      oldq_wr_ptr_reg <= 3'd0;
      newq_wr_ptr_reg <= 3'd0;
      rowq_rd_ptr_reg <= 3'd0;
      newq_level_reg  <= 5'd0;
    end else begin
      if (oldq_push) oldq_wr_ptr_reg <= oldq_wr_ptr_reg + 3'd1;
      if (r7_final) newq_wr_ptr_reg <= newq_wr_ptr_reg + 3'd1;
      if (rowq_rd_en) rowq_rd_ptr_reg <= rowq_rd_ptr_reg + 3'd1;
      newq_level_reg <= newq_level_reg + (r7_final ? 5'd1 : 5'd0) - (rowq_rd_en ? 5'd1 : 5'd0);
      if (wv_go) begin
        if (wv_layer_end) begin
          wv_j_reg    <= 5'd0;
          wq_base_reg <= wq_base_reg + wv_degree;
          if (wv_ai_reg == act_total_reg - 6'd1) begin
            wv_ai_reg   <= 6'd0;
            wv_iter_reg <= wv_iter_reg + 6'd1;
            if (wv_iter_reg + 6'd1 == iter_limit) wv_run_reg <= 1'b0;
          end else begin
            wv_ai_reg <= wv_ai_reg + 6'd1;
          end
        end else begin
          wv_j_reg <= wv_j_reg + 5'd1;
        end
      end
    end
  end

  // Write control: u is the launch, w = u + 2 the re-read
  reg u_valid_reg;
  reg u_iter_end_reg;
  reg [5:0] u_iter_reg;
  reg [2:0] w_valid_reg;  // u + 1, u + 2, u + 3
  reg [6:0] w_col_reg[1:3];
  reg [2:0] w_iter_end_reg;
  reg [5:0] w_iter_reg[1:3];
  reg [1:0] w_member_reg;  // windows of the write at w, seen at w + 1

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      u_valid_reg    <= 1'b0;
      w_valid_reg    <= 3'b000;
      w_iter_end_reg <= 3'b000;
    end else begin
      u_valid_reg    <= wv_go;
      u_iter_end_reg <= wv_iter_end;
      u_iter_reg     <= wv_iter_reg;
      w_valid_reg    <= {w_valid_reg[1:0], u_valid_reg};
      w_iter_end_reg <= {w_iter_end_reg[1:0], u_valid_reg && u_iter_end_reg};
    end
    w_col_reg[1]  <= queue_rd_data[2*Z_LANES+:7];
    w_col_reg[2]  <= w_col_reg[1];
    w_col_reg[3]  <= w_col_reg[2];
    w_iter_reg[1] <= u_iter_reg;
    w_iter_reg[2] <= w_iter_reg[1];
    w_iter_reg[3] <= w_iter_reg[2];
  end

  // u: message difference and inverse rotation
  wire [Z_LANES-1:0] u_new_sign = queue_rd_data[0+:Z_LANES];
  wire [Z_LANES-1:0] u_old_sign = queue_rd_data[Z_LANES+:Z_LANES];
  wire [ZC_W-1:0] u_shift_inv = queue_rd_data[2*Z_LANES+7+:ZC_W];
  wire [4:0] u_pos = queue_rd_data[2*Z_LANES+7+ZC_W+:5];
  reg [DIFF_VEC-1:0] u_diff;
  reg [7:0] u_new_msg;
  reg [7:0] u_old_msg;

  always @* begin
    for (lane = 0; lane < Z_LANES; lane = lane + 1) begin
      u_new_msg = message(newq_rd_data[lane*ROW_W+:ROW_W], u_pos, u_new_sign[lane]);
      u_old_msg = message(oldq_rd_data[lane*ROW_W+:ROW_W], u_pos, u_old_sign[lane]);
      u_diff[lane*DIFF_W+:DIFF_W] = {u_new_msg[7], u_new_msg} - {u_old_msg[7], u_old_msg};
    end
  end

  wire [DIFF_VEC-1:0] w1_diff;

  pud_shift #(
      .LANES(Z_LANES),
      .WIDTH(DIFF_W)
  ) u_shift_back (
      .clk     (clk),
      .zc      (zc),
      .s       (u_shift_inv),
      .in_data (u_diff),
      .out_data(w1_diff)
  );

  // w: re-read
  assign app_b_rd_en   = 1'b1;
  assign app_b_rd_addr = w_col_reg[2];

  // Windows of the syndrome check, by iteration parity
  reg  [1:0] window_open_reg;
  reg  [1:0] flip_reg;
  wire [1:0] window_opening;
  assign window_opening[0] = r0[C_ITER_START] && !r0[C_PAR];
  assign window_opening[1] = r0[C_ITER_START] && r0[C_PAR];

  // w + 1: add and saturate
  wire [6:0] s1_col = w_col_reg[3];
  wire s1_valid = w_valid_reg[2];
  wire [APP_VEC-1:0] s1_base = (s2_valid_reg && s2_col_reg == s1_col) ? s2_sum_reg :
                               (s3_valid_reg && s3_col_reg == s1_col) ? s3_sum_reg : app_b_rd_data;
  reg [APP_VEC-1:0] s1_sum;
  reg [Z_LANES-1:0] s1_flip;
  reg [10:0] s1_wide;

  always @* begin
    for (lane = 0; lane < Z_LANES; lane = lane + 1) begin
      s1_wide = {s1_base[lane*APP_W+APP_W-1], s1_base[lane*APP_W+:APP_W]} +
                {{2{w1_diff[lane*DIFF_W+DIFF_W-1]}}, w1_diff[lane*DIFF_W+:DIFF_W]};
      if ($signed(s1_wide) > $signed(11'sd511)) s1_sum[lane*APP_W+:APP_W] = APP_MAX;
      else if ($signed(s1_wide) < -$signed(11'sd511)) s1_sum[lane*APP_W+:APP_W] = APP_MIN;
      else s1_sum[lane*APP_W+:APP_W] = s1_wide[APP_W-1:0];
      s1_flip[lane] = s1_sum[lane*APP_W+APP_W-1] ^ s1_base[lane*APP_W+APP_W-1];
    end
  end

  wire s1_flipped = s1_valid && (|s1_flip);
  wire s1_iter_end = w_iter_end_reg[2];
  wire s1_par = w_iter_reg[3][0];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid;
      s3_valid_reg <= s2_valid_reg;
    end
    s2_col_reg <= s1_col;
    s2_sum_reg <= s1_sum;
    s3_col_reg <= s2_col_reg;
    s3_sum_reg <= s2_sum_reg;
  end

  // Window membership of the write issued now (at w)
  always @(posedge clk) begin
    w_member_reg <= window_open_reg | window_opening;
  end

  // Syndrome windows and layer parity
  reg syn_clean_reg;
  reg [5:0] syn_iter_reg;
  reg decide_pending_reg;
  reg [5:0] decide_count_reg;
  wire r5_layer_done = ctl_reg[5][C_VALID] && ctl_reg[5][C_LAST];
  wire r5_par = ctl_reg[5][C_PAR];

  always @(posedge clk) begin
    if (!rst_n || flush || load_done) begin
      window_open_reg    <= 2'b00;
      flip_reg           <= 2'b00;
      layer_fail_reg     <= 2'b00;
      decide_pending_reg <= 1'b0;
    end else begin
      // member flips
      if (s1_valid) begin
        if (w_member_reg[0]) flip_reg[0] <= flip_reg[0] | s1_flipped;
        if (w_member_reg[1]) flip_reg[1] <= flip_reg[1] | s1_flipped;
      end
      if (r5_layer_done && (|parity_reg)) layer_fail_reg[r5_par] <= 1'b1;
      // a window closes with its last write at w
      if (w_valid_reg[1] && w_iter_end_reg[1]) window_open_reg[w_iter_reg[2][0]] <= 1'b0;
      if (s1_valid && s1_iter_end) begin
        syn_clean_reg      <= !layer_fail_reg[s1_par] && !flip_reg[s1_par] && !s1_flipped;
        syn_iter_reg       <= w_iter_reg[3];
        decide_pending_reg <= 1'b1;
        decide_count_reg   <= {1'b0, kb} + 6'd6;
      end else if (decide_pending_reg) begin
        decide_count_reg <= decide_count_reg - 6'd1;
        if (decide_count_reg == 6'd0) decide_pending_reg <= 1'b0;
      end
      // a window opens at its iteration's first slot
      if (window_opening[0]) begin
        window_open_reg[0] <= 1'b1;
        flip_reg[0]        <= 1'b0;
        layer_fail_reg[0]  <= 1'b0;
      end
      if (window_opening[1]) begin
        window_open_reg[1] <= 1'b1;
        flip_reg[1]        <= 1'b0;
        layer_fail_reg[1]  <= 1'b0;
      end
    end
  end

  wire decide = decide_pending_reg && (decide_count_reg == 6'd0);

  // Hard decisions, snapshot and CRC feed
  reg [22*Z_LANES-1:0] hard_reg;
  reg [22*Z_LANES-1:0] snap_reg;
  reg [4:0] crc_col_reg;
  reg crc_run_reg;
  reg s3_iter_end_reg;
  reg s2_iter_end_reg;

  always @(posedge clk) s2_iter_end_reg <= s1_iter_end;

  function [Z_LANES-1:0] lane_mask;
    input [ZC_W-1:0] limit;
    integer i;
    begin
      for (i = 0; i < Z_LANES; i = i + 1) lane_mask[i] = (i < limit);
    end
  endfunction

  reg [Z_LANES-1:0] s2_hard;
  always @* begin
    for (lane = 0; lane < Z_LANES; lane = lane + 1) s2_hard[lane] = s2_sum_reg[lane*APP_W+APP_W-1];
  end

  reg [Z_LANES-1:0] load_hard;
  always @* begin
    for (lane = 0; lane < Z_LANES; lane = lane + 1)
    load_hard[lane] = app_wr_data[lane*APP_W+APP_W-1];
  end

  always @(posedge clk) begin
    if (app_wr_en && app_wr_addr < {2'd0, kb}) begin
      hard_reg[app_wr_addr*Z_LANES+:Z_LANES] <= (state_reg == S_LOAD ? load_hard : s2_hard) &
                                                lane_mask(hd_limit_reg[app_wr_addr[4:0]]);
    end
    if (hard_clear_reg) hard_reg <= 0;
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s3_iter_end_reg <= 1'b0;
      crc_run_reg     <= 1'b0;
      crc_start       <= 1'b0;
      crc_col_valid   <= 1'b0;
    end else begin
      s3_iter_end_reg <= s2_valid_reg && s2_iter_end_reg;
      crc_start       <= s3_iter_end_reg;
      crc_col_valid   <= crc_run_reg;
      if (s3_iter_end_reg) begin
        crc_run_reg <= 1'b1;
        crc_col_reg <= 5'd0;
      end else if (crc_run_reg) begin
        crc_col_reg <= crc_col_reg + 5'd1;
        if (crc_col_reg == kb - 5'd1) crc_run_reg <= 1'b0;
      end
    end
    if (s3_iter_end_reg) snap_reg <= hard_reg;
    crc_col_data <= snap_reg[crc_col_reg*Z_LANES+:Z_LANES];
  end


  // Decision
  wire es_syn = cmd_reg[`PUD_ECMD_ES_SYN];
  wire es_crc = cmd_reg[`PUD_ECMD_ES_CRC];
  wire stop_syn = es_syn && syn_clean_reg;
  wire stop_crc = es_crc && crc_pass;
  wire stop_limit = (syn_iter_reg + 6'd1 == iter_limit);
  wire stop = decide && (stop_syn || stop_crc || stop_limit);

  reg [1:0] stop_code_reg;
  reg [5:0] iters_reg;
  reg stat_valid_reg;

  always @* flush = stop;

  // Output buffer
  wire out_busy;
  reg out_load_reg;
  wire [`PUD_DHDR_W-1:0] out_hdr;

  assign out_hdr[`PUD_DHDR_SLOT] = cmd_reg[`PUD_ECMD_SLOT];
  assign out_hdr[`PUD_DHDR_CB] = cmd_reg[`PUD_ECMD_CB];
  assign out_hdr[`PUD_DHDR_C] = cmd_reg[`PUD_ECMD_C];
  assign out_hdr[`PUD_DHDR_KP] = cmd_reg[`PUD_ECMD_KP];
  assign out_hdr[`PUD_DHDR_CRC_SEL] = cmd_reg[`PUD_ECMD_CRC_SEL];
  assign out_hdr[`PUD_DHDR_A] = cmd_reg[`PUD_ECMD_A];
  assign out_hdr[`PUD_DHDR_TAG] = cmd_reg[`PUD_ECMD_TAG];
  assign out_hdr[`PUD_DHDR_ITERS] = iters_reg;
  assign out_hdr[`PUD_DHDR_STOP] = stop_code_reg;

  pud_ldpc_out #(
      .Z_LANES(Z_LANES),
      .ZC_W   (ZC_W)
  ) u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .load       (out_load_reg),
      .load_bits  (snap_reg),
      .load_zc    (zc),
      .load_kp    (kp),
      .load_hdr   (out_hdr),
      .busy       (out_busy),
      .m_dec_valid(m_dec_valid),
      .m_dec_ready(m_dec_ready),
      .m_dec_data (m_dec_data),
      .m_dec_last (m_dec_last),
      .m_dec_hdr  (m_dec_hdr)
  );

  // Block state machine
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= S_IDLE;
      out_load_reg   <= 1'b0;
      stat_valid_reg <= 1'b0;
      decoding_reg   <= 1'b0;
    end else begin
      out_load_reg   <= 1'b0;
      stat_valid_reg <= 1'b0;
      case (state_reg)
        S_IDLE: begin
          if (start_load) begin
            state_reg      <= S_LOAD;
            cmd_reg        <= loaded_cmd_reg;
            columns_reg    <= chbuf_columns;
            load_count_reg <= 7'd0;
            zc_odd_reg     <= odd_next[3:0];
            zc_tz_reg      <= tz_next;
            act_total_reg  <= 6'd0;
          end
        end
        S_LOAD: begin
          load_count_reg <= load_count_reg + 7'd1;
          if (list_take_reg) act_total_reg <= act_total_reg + 6'd1;
          if (load_done) begin
            state_reg    <= S_DECODE;
            decoding_reg <= 1'b1;
          end
        end
        S_DECODE: begin
          if (stop) begin
            stop_code_reg  <= stop_syn ? `PUD_STOP_SYNDROME : (stop_crc ? `PUD_STOP_CRC : `PUD_STOP_LIMIT);
            iters_reg <= syn_iter_reg + 6'd1;
            stat_valid_reg <= 1'b1;
            decoding_reg <= 1'b0;
            state_reg <= S_OUTPUT;
          end
        end
        S_OUTPUT: begin
          if (!out_busy && !out_load_reg) begin
            out_load_reg <= 1'b1;
            state_reg    <= S_IDLE;
          end
        end
        default: state_reg <= S_IDLE;
      endcase
    end
  end

  // Layer ROM rows, one cycle ahead of the active list
  always @(posedge clk) begin
    list_take_reg   <= (state_reg == S_LOAD) && (load_count_reg < {1'b0, nlayers}) &&
                       (layer_rom_row < rows);
    list_row_reg <= layer_rom_row;
    list_entry_reg <= layer_rom_entry;
    list_count_reg <= layer_rom_count;
    list_degree_reg <= layer_rom_degree;
  end

  // Active list fill
  // A one-hot slot pointer gives every entry a two-input enable, which keeps
  // the layer ROM and the load count out of the entry write decode.
  always @(posedge clk) begin
    if (!rst_n || start_load) begin
      act_slot_reg <= {{45{1'b0}}, 1'b1};
    end else if (list_take_reg) begin
      act_slot_reg <= {act_slot_reg[44:0], 1'b0};
    end
  end

  always @(posedge clk) begin
    for (lane = 0; lane < 46; lane = lane + 1) begin
      if (list_take_reg && act_slot_reg[lane]) begin
        act_row_reg[lane]    <= list_row_reg;
        act_entry_reg[lane]  <= list_entry_reg;
        act_count_reg[lane]  <= list_count_reg;
        act_degree_reg[lane] <= list_degree_reg;
      end
    end
  end

  // Load datapath
  always @(posedge clk) begin
    load_col_valid_reg <= (state_reg == S_LOAD) && (load_count_reg < ncols);
    load_write_reg     <= (state_reg == S_LOAD) && (load_count_reg < ncols);
    load_col_reg       <= load_count_reg;
    if (state_reg == S_IDLE) load_base_reg <= 15'd0;
    else if (state_reg == S_LOAD) load_base_reg <= load_base_reg + {{(15 - ZC_W) {1'b0}}, zc};
    load_base_d_reg <= load_base_reg;
    if (load_col_valid_reg && load_col_reg < 7'd22) begin
      hd_limit_reg[load_col_reg[4:0]] <= hd_limit(load_base_d_reg, kp, zc);
    end
  end

  wire s2_valid_next = s1_valid && !flush;

  always @(posedge clk) begin
    if (!rst_n) begin
      app_wr_en <= 1'b0;
    end else begin
      app_wr_en <= (load_col_valid_reg && state_reg == S_LOAD) || s2_valid_next;
    end
    app_wr_addr <= load_write_reg ? load_col_reg : s1_col;
    app_wr_data <= load_write_reg ? load_value : s1_sum;
  end


  // Statistics
  always @(posedge clk) begin
    if (load_done) cycles_reg <= 16'd0;
    else if (decoding_reg) cycles_reg <= cycles_reg + 16'd1;
  end

  assign stat_valid = stat_valid_reg;
  assign stat_iters = iters_reg;
  assign stat_cycles = cycles_reg;

  assign idle = !cmd_valid && !chbuf_busy && (state_reg == S_IDLE) && !out_busy && !out_load_reg;

endmodule
