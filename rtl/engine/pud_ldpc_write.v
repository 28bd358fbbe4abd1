// APP memory and write pipeline of the LDPC engine
//
// Each launched edge forms its message difference (new minus old), rotates it
// back, re-reads its column through the second APP copy, adds with saturation
// and writes both copies. The two writes still in flight are forwarded by
// column into the re-read and into the read stream, so a write is seen by
// every read issued after it. During a block load the channel columns take
// the write port instead.
module pud_ldpc_write #(
    parameter Z_LANES = 384,
    parameter ZC_W = 9,
    parameter FLIP_GROUPS = (Z_LANES + 7) / 8
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire [ZC_W-1:0] zc,

    // Channel columns of a load
    input wire                  load_wr_en,
    input wire                  load_select,
    input wire [           6:0] load_col,
    input wire [Z_LANES*10-1:0] load_value,

    // Soft copy through the re-read port
    input  wire                  copy_rd_valid,
    input  wire [           6:0] copy_rd_col,
    output wire [Z_LANES*10-1:0] copy_rd_data,

    // Read stream
    input  wire [           6:0] app_rd_addr,
    input  wire [           6:0] r1_col,
    output wire [Z_LANES*10-1:0] r1_app,

    // Write launch and its queued edge and rows
    input wire                          wv_go,
    input wire                          wv_iter_end,
    input wire [                   5:0] wv_iter,
    input wire [2*Z_LANES+7+ZC_W+5-1:0] queue_rd_data,
    input wire [        Z_LANES*20-1:0] oldq_rd_data,
    input wire [        Z_LANES*20-1:0] newq_rd_data,

    // Syndrome and hard-decision taps
    output wire                   s1_valid,
    output wire [FLIP_GROUPS-1:0] s1_flip_groups,
    output wire               s1_iter_end,
    output wire [        5:0] s1_iter,
    output wire               close_valid,
    output wire               close_par,
    output wire               s2_valid,
    output wire [Z_LANES-1:0] s2_hard,
    output wire               app_write,
    output wire [        6:0] app_write_col,
    output wire [Z_LANES-1:0] app_write_hard
);

  localparam APP_W = 10;
  localparam DIFF_W = 9;
  localparam ROW_W = 20;
  localparam APP_VEC = Z_LANES * APP_W;
  localparam DIFF_VEC = Z_LANES * DIFF_W;
  localparam [APP_W-1:0] APP_MAX = 10'sd511;
  localparam [APP_W-1:0] APP_MIN = -10'sd511;

  integer lane;

  // APP memory, two copies written together
  wire [APP_VEC-1:0] app_a_rd_data;
  wire [6:0] app_b_rd_addr;
  wire [APP_VEC-1:0] app_b_rd_data;
  reg app_wr_en;
  reg [6:0] app_wr_addr;
  reg [APP_VEC-1:0] app_wr_data;

  // Both APP copies are read every cycle. A gated read enable fans out to
  // every tile of the copy and misses the clock before buffering, and the
  // words of idle slots are never used.
  pud_ram_1r1w #(
      .DEPTH(68),
      .WIDTH(APP_VEC)
  ) u_app_a (
      .clk    (clk),
      .wr_en  (app_wr_en),
      .wr_addr(app_wr_addr),
      .wr_data(app_wr_data),
      .rd_en  (1'b1),
      .rd_addr(app_rd_addr),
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
      .rd_en  (1'b1),
      .rd_addr(app_b_rd_addr),
      .rd_data(app_b_rd_data)
  );

  // Writes in flight
  reg s2_valid_reg;
  reg [6:0] s2_col_reg;
  reg [APP_VEC-1:0] s2_sum_reg;
  reg s3_valid_reg;
  reg [6:0] s3_col_reg;
  reg [APP_VEC-1:0] s3_sum_reg;

  // Read stream forwarding at r + 1
  assign r1_app = (s2_valid_reg && s2_col_reg == r1_col) ? s2_sum_reg :
                  (s3_valid_reg && s3_col_reg == r1_col) ? s3_sum_reg : app_a_rd_data;

  // Write control: u is the launch, w = u + 2 the re-read
  reg u_valid_reg;
  reg u_iter_end_reg;
  reg [5:0] u_iter_reg;
  reg [2:0] w_valid_reg;  // u + 1, u + 2, u + 3
  reg [6:0] w_col_reg[1:3];
  reg [2:0] w_iter_end_reg;
  reg [5:0] w_iter_reg[1:3];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      u_valid_reg    <= 1'b0;
      w_valid_reg    <= 3'b000;
      w_iter_end_reg <= 3'b000;
    end else begin
      u_valid_reg    <= wv_go;
      u_iter_end_reg <= wv_iter_end;
      u_iter_reg     <= wv_iter;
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
  // A kept copy of w_col_reg[2] drives the tiles of the second APP copy, so
  // that the column pipeline does not carry that load. Between a stop and the
  // next decode no re-read is in flight, and the soft copy takes the port.
  (* keep *) reg [6:0] reread_addr_reg;

  always @(posedge clk) reread_addr_reg <= copy_rd_valid ? copy_rd_col : w_col_reg[1];

  assign app_b_rd_addr = reread_addr_reg;
  assign copy_rd_data  = app_b_rd_data;

  // w + 1: add and saturate
  // The forwarding selects are compared a cycle early, on the columns that
  // will be s1, s2 and s3, and held in kept copies per group of lanes. The
  // select then leaves a register instead of a compare, and each copy drives
  // only a share of the 10-bit lanes.
  localparam FWD_COPIES = 8;
  wire [6:0] s1_col = w_col_reg[3];
  (* keep *) reg [FWD_COPIES-1:0] fwd_near_reg;
  (* keep *) reg [FWD_COPIES-1:0] fwd_far_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      fwd_near_reg <= {FWD_COPIES{1'b0}};
      fwd_far_reg  <= {FWD_COPIES{1'b0}};
    end else begin
      fwd_near_reg <= {FWD_COPIES{w_valid_reg[2] && (w_col_reg[3] == w_col_reg[2])}};
      fwd_far_reg  <= {FWD_COPIES{s2_valid_reg && (s2_col_reg == w_col_reg[2])}};
    end
  end

  // The sum is formed for all three bases side by side, and the forwarding
  // select picks among the results. Its copies then load only the last mux,
  // after the adds, instead of standing in front of them.
  function [APP_W:0] add_flip;
    input [APP_W-1:0] base;
    input [DIFF_W-1:0] diff;
    reg [APP_W:0] wide;
    begin
      wide = {base[APP_W-1], base} + {{2{diff[DIFF_W-1]}}, diff};
      if ($signed(wide) > $signed(11'sd511)) add_flip[APP_W-1:0] = APP_MAX;
      else if ($signed(wide) < -$signed(11'sd511)) add_flip[APP_W-1:0] = APP_MIN;
      else add_flip[APP_W-1:0] = wide[APP_W-1:0];
      // Saturation keeps the sign of the wide sum, so the flip skips the clamp
      add_flip[APP_W] = wide[APP_W] ^ base[APP_W-1];
    end
  endfunction

  // s1_base is read by the engine checker only
  // verilator lint_off UNUSEDSIGNAL
  reg [APP_VEC-1:0] s1_base;
  // verilator lint_on UNUSEDSIGNAL
  reg [APP_VEC-1:0] s1_sum;
  reg [Z_LANES-1:0] s1_flip;
  reg [APP_W:0] near_sum;
  reg [APP_W:0] far_sum;
  reg [APP_W:0] read_sum;

  always @* begin
    for (lane = 0; lane < Z_LANES; lane = lane + 1) begin
      near_sum = add_flip(s2_sum_reg[lane*APP_W+:APP_W], w1_diff[lane*DIFF_W+:DIFF_W]);
      far_sum  = add_flip(s3_sum_reg[lane*APP_W+:APP_W], w1_diff[lane*DIFF_W+:DIFF_W]);
      read_sum = add_flip(app_b_rd_data[lane*APP_W+:APP_W], w1_diff[lane*DIFF_W+:DIFF_W]);
      if (fwd_near_reg[lane%FWD_COPIES]) begin
        s1_base[lane*APP_W+:APP_W] = s2_sum_reg[lane*APP_W+:APP_W];
        s1_sum[lane*APP_W+:APP_W]  = near_sum[APP_W-1:0];
        s1_flip[lane]              = near_sum[APP_W];
      end else if (fwd_far_reg[lane%FWD_COPIES]) begin
        s1_base[lane*APP_W+:APP_W] = s3_sum_reg[lane*APP_W+:APP_W];
        s1_sum[lane*APP_W+:APP_W]  = far_sum[APP_W-1:0];
        s1_flip[lane]              = far_sum[APP_W];
      end else begin
        s1_base[lane*APP_W+:APP_W] = app_b_rd_data[lane*APP_W+:APP_W];
        s1_sum[lane*APP_W+:APP_W]  = read_sum[APP_W-1:0];
        s1_flip[lane]              = read_sum[APP_W];
      end
    end
  end

  // Flips per group of eight lanes, joined by the stop unit a cycle later
  reg [FLIP_GROUPS-1:0] flip_groups;

  always @* begin
    flip_groups = {FLIP_GROUPS{1'b0}};
    for (lane = 0; lane < Z_LANES; lane = lane + 1) begin
      flip_groups[lane>>3] = flip_groups[lane>>3] | s1_flip[lane];
    end
  end

  assign s1_valid       = w_valid_reg[2];
  assign s1_flip_groups = flip_groups;
  assign s1_iter_end = w_iter_end_reg[2];
  assign s1_iter     = w_iter_reg[3];
  assign close_valid = w_valid_reg[1] && w_iter_end_reg[1];
  assign close_par   = w_iter_reg[2][0];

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

  // APP write, from the load or from w + 1
  wire s2_valid_next = s1_valid && !flush;

  always @(posedge clk) begin
    if (!rst_n) begin
      app_wr_en <= 1'b0;
    end else begin
      app_wr_en <= load_wr_en || s2_valid_next;
    end
    app_wr_addr <= load_select ? load_col : s1_col;
    app_wr_data <= load_select ? load_value : s1_sum;
  end

  // Sign bits of the writes
  reg [Z_LANES-1:0] s2_hard_bits;
  reg [Z_LANES-1:0] app_write_bits;

  always @* begin
    for (lane = 0; lane < Z_LANES; lane = lane + 1) begin
      s2_hard_bits[lane]   = s2_sum_reg[lane*APP_W+APP_W-1];
      app_write_bits[lane] = app_wr_data[lane*APP_W+APP_W-1];
    end
  end

  assign s2_valid       = s2_valid_reg;
  assign s2_hard        = s2_hard_bits;
  assign app_write      = app_wr_en;
  assign app_write_col  = app_wr_addr;
  assign app_write_hard = app_write_bits;

endmodule
