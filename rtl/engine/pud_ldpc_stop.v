// Syndrome, CRC and stop decision of the LDPC engine
//
// Each iteration opens a syndrome window at its first read slot, and the
// window stays clean while every layer's parity is clear and no write flips a
// sign until the iteration's last write. The hard decisions of the systematic
// columns follow the APP writes, are copied into a snapshot at each
// iteration's end and run through the CRC during the next iteration. A clean
// window, a passing CRC, the block's cap or the governor's deadline stops it.
`include "pud_defs.vh"

module pud_ldpc_stop #(
    parameter Z_LANES = 384,
    parameter ZC_W = 9,
    parameter FLIP_GROUPS = (Z_LANES + 7) / 8
) (
    input wire clk,
    input wire rst_n,

    // Block parameters
    input wire            load_done,
    input wire            loading,
    input wire [     4:0] kb,
    input wire [     5:0] iter_cap,
    input wire            es_syn,
    input wire            es_crc,
    input wire            crc_init,
    input wire [     1:0] crc_sel,
    input wire [ZC_W-1:0] crc_zc,

    // Deadline backstop of a governed block
    input wire                    backstop,
    input wire [             5:0] min_iter,
    input wire [`PUD_TIME_W-1:0] time_now,
    input wire [`PUD_TIME_W-1:0] backstop_time,

    // Hard-decision limits of the systematic columns, from the load
    input wire            hard_clear,
    input wire            limit_wr_en,
    input wire [     4:0] limit_wr_col,
    input wire [ZC_W-1:0] limit_wr_value,

    // Read stream
    input wire [1:0] window_opening,
    input wire       r5_layer_done,
    input wire       r5_par,
    input wire       parity_fail,

    // Write stream
    input wire                   s1_valid,
    input wire [FLIP_GROUPS-1:0] s1_flip_groups,
    input wire               s1_iter_end,
    input wire [        5:0] s1_iter,
    input wire               close_valid,
    input wire               close_par,
    input wire               s2_valid,
    input wire [Z_LANES-1:0] s2_hard,
    input wire               app_write,
    input wire [        6:0] app_write_col,
    input wire [Z_LANES-1:0] app_write_hard,

    // Decision
    output wire                  decide,
    output wire                  stop,
    output wire [           1:0] stop_code,
    output wire [           5:0] stop_iters,
    output wire [22*Z_LANES-1:0] snapshot
);

  wire flush = stop;

  // Windows of the syndrome check, by iteration parity
  reg [1:0] window_open_reg;
  reg [1:0] flip_reg;
  reg [1:0] layer_fail_reg;
  reg [1:0] w_member_reg;  // windows of the write at w, seen at w + 1

  wire s1_par = s1_iter[0];

  // Window membership of the write issued now (at w)
  always @(posedge clk) begin
    w_member_reg <= window_open_reg | window_opening;
  end

  // Sign flips of the writes, a cycle late
  // The flip of the write at s1 is registered in groups of lanes and joined
  // here at s2, so that the re-read's add is not followed by the whole lane OR
  // in one cycle. The flip of the write before the iteration's last one is
  // still in flight when the iteration ends and is taken in by hand.
  reg flip_valid_reg;
  reg [FLIP_GROUPS-1:0] flip_group_reg;
  reg [1:0] flip_member_reg;
  wire flip_late = flip_valid_reg && (|flip_group_reg);

  always @(posedge clk) begin
    flip_group_reg  <= s1_flip_groups;
    flip_member_reg <= w_member_reg;
  end

  // Syndrome windows and layer parity
  reg syn_early_reg;
  reg syn_late_reg;
  reg syn_clean_reg;
  reg [5:0] syn_iter_reg;
  reg decide_pending_reg;
  reg [5:0] decide_count_reg;

  always @(posedge clk) begin
    if (!rst_n || flush || load_done) begin
      window_open_reg    <= 2'b00;
      flip_reg           <= 2'b00;
      layer_fail_reg     <= 2'b00;
      flip_valid_reg     <= 1'b0;
      syn_late_reg       <= 1'b0;
      decide_pending_reg <= 1'b0;
    end else begin
      flip_valid_reg <= s1_valid;
      // member flips
      if (flip_late) flip_reg <= flip_reg | flip_member_reg;
      if (r5_layer_done && parity_fail) layer_fail_reg[r5_par] <= 1'b1;
      // a window closes with its last write at w
      if (close_valid) window_open_reg[close_par] <= 1'b0;
      syn_late_reg <= s1_valid && s1_iter_end;
      if (syn_late_reg) syn_clean_reg <= syn_early_reg && !flip_late;
      if (s1_valid && s1_iter_end) begin
        syn_early_reg      <= !layer_fail_reg[s1_par] && !flip_reg[s1_par] &&
                              !(flip_late && flip_member_reg[s1_par]);
        syn_iter_reg       <= s1_iter;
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

  assign decide = decide_pending_reg && (decide_count_reg == 6'd0);

  // Hard-decision limit per systematic column: lanes at or above it are 0
  reg [ZC_W-1:0] hd_limit_reg[0:21];

  always @(posedge clk) begin
    if (limit_wr_en) hd_limit_reg[limit_wr_col] <= limit_wr_value;
  end

  // Hard decisions, snapshot and CRC feed
  reg [22*Z_LANES-1:0] hard_reg;
  reg [22*Z_LANES-1:0] snap_reg;
  reg [4:0] crc_col_reg;
  reg crc_run_reg;
  reg s3_iter_end_reg;
  reg s2_iter_end_reg;
  reg crc_start;
  reg crc_col_valid;
  reg [Z_LANES-1:0] crc_col_data;
  wire crc_pass;

  always @(posedge clk) s2_iter_end_reg <= s1_iter_end;

  function [Z_LANES-1:0] lane_mask;
    input [ZC_W-1:0] limit;
    integer i;
    begin
      for (i = 0; i < Z_LANES; i = i + 1) lane_mask[i] = (i < limit);
    end
  endfunction

  // Limit of the written column
  // The select is decoded over the 22 entries, so a column index past them
  // (a parity column, which is never kept) reads 0 rather than past the array.
  reg [ZC_W-1:0] write_limit;
  integer limit_index;

  always @* begin
    write_limit = {ZC_W{1'b0}};
    for (limit_index = 0; limit_index < 22; limit_index = limit_index + 1) begin
      if (app_write_col[4:0] == limit_index[4:0]) write_limit = hd_limit_reg[limit_index];
    end
  end

  always @(posedge clk) begin
    if (app_write && app_write_col < {2'd0, kb}) begin
      hard_reg[app_write_col*Z_LANES+:Z_LANES] <= (loading ? app_write_hard : s2_hard) &
          lane_mask(write_limit);
    end
    if (hard_clear) hard_reg <= 0;
  end

  // Snapshot column for the CRC
  // The count passes the last column by one when a run ends, so the select is
  // decoded over the 22 columns and gives 0 there instead of a read past the
  // snapshot. The CRC takes no column then.
  reg [Z_LANES-1:0] crc_col_select;
  integer snap_index;

  always @* begin
    crc_col_select = {Z_LANES{1'b0}};
    for (snap_index = 0; snap_index < 22; snap_index = snap_index + 1) begin
      if (crc_col_reg == snap_index[4:0]) crc_col_select = snap_reg[snap_index*Z_LANES+:Z_LANES];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s3_iter_end_reg <= 1'b0;
      crc_run_reg     <= 1'b0;
      crc_start       <= 1'b0;
      crc_col_valid   <= 1'b0;
    end else begin
      s3_iter_end_reg <= s2_valid && s2_iter_end_reg;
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
    crc_col_data <= crc_col_select;
  end

  pud_ldpc_crc #(
      .Z_LANES(Z_LANES)
  ) u_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .init     (crc_init),
      .crc_sel  (crc_sel),
      .zc       (crc_zc),
      .start    (crc_start),
      .col_valid(crc_col_valid),
      .col_data (crc_col_data),
      .pass     (crc_pass)
  );

  // Decision
  // The backstop compares TIME of this very cycle, so both operands come
  // straight from registers and only the sign of the difference is used.
  // verilator lint_off UNUSEDSIGNAL
  wire [`PUD_TIME_W-1:0] backstop_left = time_now - backstop_time;
  // verilator lint_on UNUSEDSIGNAL
  wire stop_syn = es_syn && syn_clean_reg;
  wire stop_crc = es_crc && crc_pass;
  wire stop_limit = (syn_iter_reg + 6'd1 == iter_cap);
  wire stop_deadline = backstop && (syn_iter_reg + 6'd1 >= min_iter) &&
      !backstop_left[`PUD_TIME_W-1];

  assign stop = decide && (stop_syn || stop_crc || stop_limit || stop_deadline);
  assign stop_code = stop_syn ? `PUD_STOP_SYNDROME : stop_crc ? `PUD_STOP_CRC :
                     stop_limit ? `PUD_STOP_LIMIT : `PUD_STOP_DEADLINE;
  assign stop_iters = syn_iter_reg + 6'd1;
  assign snapshot = snap_reg;

endmodule
