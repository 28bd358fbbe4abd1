// Read sequencer and read pipeline of the LDPC engine
//
// The sequencer walks the active layers and their entries, one ROM slot per
// cycle, and the pipeline reads each column from the APP memory, rotates it by
// V mod Zc, subtracts the edge's old check message and hands sign and
// magnitude to the check-node update. The old messages come from the check
// row and edge sign memories, which the check-node update writes back.
module pud_ldpc_read #(
    parameter Z_LANES = 384,
    parameter ZC_W = 9
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // Block parameters and active layers
    input wire            load_done,
    input wire            bg,
    input wire [     2:0] ils,
    input wire [ZC_W-1:0] zc,
    input wire [     3:0] zc_odd,
    input wire [     3:0] zc_tz,
    input wire [     5:0] iter_limit,
    input wire [     5:0] act_total,
    input wire [46*6-1:0] act_row,
    input wire [46*9-1:0] act_entry,
    input wire [46*5-1:0] act_count,
    input wire [46*5-1:0] act_degree,

    // APP read at r + 0, forwarded value at r + 1
    output wire [           6:0] app_rd_addr,
    output wire [           6:0] r1_col,
    input  wire [Z_LANES*10-1:0] r1_app,

    // Check rows written by the check-node update
    input wire                  check_wr_en,
    input wire [           5:0] check_wr_addr,
    input wire [Z_LANES*20-1:0] check_wr_data,

    // Old row of a layer, at its last read + 3
    output wire                  oldq_push,
    output wire [Z_LANES*20-1:0] r3_old_row,

    // Edge at r + 6
    output wire                 r6_valid,
    output wire                 r6_first,
    output wire                 r6_last,
    output wire [          4:0] r6_pos,
    output wire [          4:0] r5_write_slot,
    output wire [          6:0] r6_col,
    output wire [     ZC_W-1:0] r6_shift_inv,
    output wire [  Z_LANES-1:0] r6_old_sign,
    output wire [  Z_LANES-1:0] r6_sign,
    output wire [Z_LANES*7-1:0] r6_mag,

    // Layer end at r + 7
    output wire       r7_final,
    output wire [5:0] r7_row,

    // Syndrome inputs
    output wire [1:0] window_opening,
    output wire       r5_layer_done,
    output wire       r5_par,
    output wire       parity_fail
);

  localparam APP_W = 10;
  localparam ROW_W = 20;
  localparam APP_VEC = Z_LANES * APP_W;
  localparam ROW_VEC = Z_LANES * ROW_W;

  integer lane;

  // Active layer lists padded to 64 entries
  // The layer index is six bits wide, so every read of the lists stays inside
  // them even from a state that no reset leads to.
  localparam LIST_ENTRIES = 64;
  wire [LIST_ENTRIES*6-1:0] list_row = {{((LIST_ENTRIES - 46) * 6) {1'b0}}, act_row};
  wire [LIST_ENTRIES*9-1:0] list_entry = {{((LIST_ENTRIES - 46) * 9) {1'b0}}, act_entry};
  wire [LIST_ENTRIES*5-1:0] list_count = {{((LIST_ENTRIES - 46) * 5) {1'b0}}, act_count};
  wire [LIST_ENTRIES*5-1:0] list_degree = {{((LIST_ENTRIES - 46) * 5) {1'b0}}, act_degree};

  // Read sequencer: active layer, entry in layer, iteration
  reg fa_run_reg;
  reg [5:0] fa_ai_reg;
  reg [4:0] fa_e_reg;
  reg [5:0] fa_iter_reg;

  wire fa_last_entry = (fa_e_reg == list_count[fa_ai_reg*5+:5] - 5'd1);
  wire fa_last_layer = (fa_ai_reg == act_total - 6'd1);

  reg fb_valid_reg;
  reg [8:0] fb_addr_reg;
  // The shift columns of the ROM take a kept copy of the address, so the
  // address flops do not drive the whole table through one buffer tree. The
  // graph bit is copied next to each address as well, because the command
  // register that holds it fans out across the whole engine.
  (* keep *) reg [8:0] fb_shift_addr_reg;
  (* keep *) reg fb_bg_reg;
  (* keep *) reg fb_shift_bg_reg;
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
    fb_addr_reg            <= list_entry[fa_ai_reg*9+:9] + {4'd0, fa_e_reg};
    fb_shift_addr_reg      <= list_entry[fa_ai_reg*9+:9] + {4'd0, fa_e_reg};
    fb_bg_reg              <= bg;
    fb_shift_bg_reg        <= bg;
    fb_row_reg             <= list_row[fa_ai_reg*6+:6];
    fb_degree_reg          <= list_degree[fa_ai_reg*5+:5];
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
  // verilator lint_off UNUSEDSIGNAL
  wire [71:0] rom_unused_shifts;
  wire rom_unused_idle;
  wire [6:0] rom_unused_col;
  wire [4:0] rom_unused_pos;
  wire rom_unused_first;
  wire rom_unused_last;
  wire [4:0] rom_unused_write_slot;
  wire [8:0] rom_unused_edge;
  // verilator lint_on UNUSEDSIGNAL
  wire [71:0] rom_shifts;

  pud_bg_entry_rom u_entry_rom (
      .bg        (fb_bg_reg),
      .addr      (fb_addr_reg),
      .idle      (rom_idle),
      .col       (rom_col),
      .pos       (rom_pos),
      .first     (rom_first),
      .last      (rom_last),
      .write_slot(rom_write_slot),
      .edge_index(rom_edge),
      .shifts    (rom_unused_shifts)
  );

  pud_bg_entry_rom u_shift_rom (
      .bg        (fb_shift_bg_reg),
      .addr      (fb_shift_addr_reg),
      .idle      (rom_unused_idle),
      .col       (rom_unused_col),
      .pos       (rom_unused_pos),
      .first     (rom_unused_first),
      .last      (rom_unused_last),
      .write_slot(rom_unused_write_slot),
      .edge_index(rom_unused_edge),
      .shifts    (rom_shifts)
  );

  // Lifting set select, one-hot
  // The set is fixed for a block and settles during the load, so a decoded
  // register turns the pick of V into one AND-OR level after the ROM.
  reg [7:0] ils_hot_reg;
  reg [8:0] rom_v;
  integer set;

  always @(posedge clk) ils_hot_reg <= 8'd1 << ils;

  always @* begin
    rom_v = 9'd0;
    for (set = 0; set < 8; set = set + 1) begin
      rom_v = rom_v | ({9{ils_hot_reg[set]}} & rom_shifts[set*9+:9]);
    end
  end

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
    fc_v_reg <= rom_v;
  end

  // Shift remainder, three cycles: fc_ctl_reg is slot r - 2
  wire [8:0] shift_rem;

  pud_ldpc_rem u_rem (
      .clk(clk),
      .v  (fc_v_reg),
      .odd(zc_odd),
      .tz (zc_tz),
      .rem(shift_rem)
  );

  // Read pipeline control, ctl_reg[d] is slot r + d
  reg [CTL_W-1:0] pre_ctl_reg;
  reg [CTL_W-1:0] ctl_reg[0:7];

  wire [CTL_W-1:0] r0 = ctl_reg[0];

  // APP read address copy
  // The address fans out to every tile of the APP copy, so a kept copy of
  // the column field drives it and ctl_reg[0] feeds only the pipeline.
  (* keep *) reg [6:0] app_rd_addr_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pre_ctl_reg     <= {CTL_W{1'b0}};
      app_rd_addr_reg <= 7'd0;
      for (lane = 0; lane < 8; lane = lane + 1) ctl_reg[lane] <= {CTL_W{1'b0}};
    end else begin
      pre_ctl_reg     <= fc_ctl_reg;
      app_rd_addr_reg <= pre_ctl_reg[C_COL+:7];
      ctl_reg[0]      <= pre_ctl_reg;
      for (lane = 1; lane < 8; lane = lane + 1) ctl_reg[lane] <= ctl_reg[lane-1];
    end
  end

  // r + 0: APP read
  assign app_rd_addr = app_rd_addr_reg;

  // r + 1: forward rotation of the forwarded column
  assign r1_col = ctl_reg[1][C_COL+:7];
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

  reg [Z_LANES-1:0] r6_sign_reg;

  pud_ram_1r1w #(
      .DEPTH(316),
      .WIDTH(Z_LANES)
  ) u_signs (
      .clk    (clk),
      .wr_en  (ctl_reg[6][C_VALID]),
      .wr_addr(ctl_reg[6][C_EDGE+:9]),
      .wr_data(r6_sign_reg),
      .rd_en  (ctl_reg[2][C_VALID]),
      .rd_addr(ctl_reg[2][C_EDGE+:9]),
      .rd_data(sign_rd_data)
  );

  // r + 3: old message of the edge
  wire r3_iter0 = ctl_reg[3][C_ITER0];
  wire [4:0] r3_pos = ctl_reg[3][C_POS+:5];
  wire [Z_LANES-1:0] r3_old_sign = r3_iter0 ? {Z_LANES{1'b0}} : sign_rd_data;

  assign r3_old_row = r3_iter0 ? {ROW_VEC{1'b0}} : check_rd_data;
  assign oldq_push  = ctl_reg[3][C_VALID] && ctl_reg[3][C_LAST];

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

  // r + 4: variable-to-check value and parity
  reg [10:0] r5_q_reg[0:Z_LANES-1];
  reg [Z_LANES-1:0] parity_reg;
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
  reg [Z_LANES*7-1:0] r6_mag_reg;

  generate
    for (g = 0; g < Z_LANES; g = g + 1) begin : g_mag
      wire [10:0] q = r5_q_reg[g];
      wire [10:0] q_abs = q[10] ? -q : q;
      always @(posedge clk) begin
        r6_sign_reg[g]     <= q[10];
        r6_mag_reg[g*7+:7] <= (q_abs > 11'd127) ? 7'd127 : q_abs[6:0];
      end
    end
  endgenerate

  // r + 6: edge to the check-node update
  assign r6_valid          = ctl_reg[6][C_VALID];
  assign r6_first          = ctl_reg[6][C_FIRST];
  assign r6_last           = ctl_reg[6][C_LAST];
  assign r6_pos            = ctl_reg[6][C_POS+:5];
  assign r5_write_slot     = ctl_reg[5][C_WSLOT+:5];
  assign r6_col            = ctl_reg[6][C_COL+:7];
  assign r6_shift_inv      = shift_inv_reg[6];
  assign r6_old_sign       = old_sign_reg[6];
  assign r6_sign           = r6_sign_reg;
  assign r6_mag            = r6_mag_reg;

  // r + 7: layer end
  assign r7_final          = ctl_reg[7][C_VALID] && ctl_reg[7][C_LAST];
  assign r7_row            = ctl_reg[7][C_ROW+:6];

  // Syndrome windows open at an iteration's first slot
  assign window_opening[0] = r0[C_ITER_START] && !r0[C_PAR];
  assign window_opening[1] = r0[C_ITER_START] && r0[C_PAR];
  assign r5_layer_done     = ctl_reg[5][C_VALID] && ctl_reg[5][C_LAST];
  assign r5_par            = ctl_reg[5][C_PAR];
  assign parity_fail       = |parity_reg;

endmodule
