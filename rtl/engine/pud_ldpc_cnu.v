// Check-node update, row queues and write sequencer of the LDPC engine
//
// The min finder keeps two minima, the index of the first and the sign
// product of a layer's edges, and at the layer's last edge the new row goes to
// the check memory and to the new-row queue beside the old row. The write
// sequencer replays each layer's edges from the edge queue once its new row is
// queued, one per cycle, in the write order that the ROM gave them.
module pud_ldpc_cnu #(
    parameter Z_LANES = 384,
    parameter ZC_W = 9
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // Block parameters and active layers
    input wire            load_done,
    input wire [     3:0] offset,
    input wire [     5:0] iter_limit,
    input wire [     5:0] act_total,
    input wire [46*5-1:0] act_degree,

    // Old row of a layer, at its last read + 3
    input wire                  oldq_push,
    input wire [Z_LANES*20-1:0] r3_old_row,

    // Edge at r + 6
    input wire                 r6_valid,
    input wire                 r6_first,
    input wire                 r6_last,
    input wire [          4:0] r6_pos,
    input wire [          4:0] r5_write_slot,
    input wire [          6:0] r6_col,
    input wire [     ZC_W-1:0] r6_shift_inv,
    input wire [  Z_LANES-1:0] r6_old_sign,
    input wire [  Z_LANES-1:0] r6_sign,
    input wire [Z_LANES*7-1:0] r6_mag,

    // Layer end at r + 7
    input wire       r7_final,
    input wire [5:0] r7_row,

    // New check row
    output wire                  check_wr_en,
    output wire [           5:0] check_wr_addr,
    output wire [Z_LANES*20-1:0] check_wr_data,

    // Write launch, one cycle ahead of the queue data
    output wire                          wv_go,
    output wire                          wv_iter_end,
    output wire [                   5:0] wv_iter,
    output wire [2*Z_LANES+7+ZC_W+5-1:0] queue_rd_data,
    output wire [        Z_LANES*20-1:0] oldq_rd_data,
    output wire [        Z_LANES*20-1:0] newq_rd_data
);

  localparam ROW_W = 20;
  localparam ROW_VEC = Z_LANES * ROW_W;
  localparam QUEUE_W = 2 * Z_LANES + 7 + ZC_W + 5;
  localparam ROWQ_DEPTH = 8;

  integer lane;

  // r + 6: min finder
  reg [6:0] min1_reg[0:Z_LANES-1];
  reg [6:0] min2_reg[0:Z_LANES-1];
  reg [4:0] idx_reg[0:Z_LANES-1];
  reg [Z_LANES-1:0] sp_reg;

  genvar g;
  generate
    for (g = 0; g < Z_LANES; g = g + 1) begin : g_min
      wire [6:0] cur1 = r6_first ? 7'd127 : min1_reg[g];
      wire [6:0] cur2 = r6_first ? 7'd127 : min2_reg[g];
      wire [6:0] mag = r6_mag[g*7+:7];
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
          sp_reg[g] <= (r6_first ? 1'b0 : sp_reg[g]) ^ r6_sign[g];
        end
      end
    end
  endgenerate

  // Edge queue push
  // The write address is summed a cycle ahead, from the next layer base and
  // the slot at r + 5, so that no adder sits in front of the queue tiles.
  reg [5:0] rq_base_reg;
  reg [5:0] queue_wr_addr_reg;
  wire rq_clear = !rst_n || flush || load_done;
  wire [5:0] rq_base_next = (r6_valid && r6_last) ? rq_base_reg + r6_pos + 6'd1 : rq_base_reg;
  wire [QUEUE_W-1:0] queue_wr_data = {r6_pos, r6_shift_inv, r6_col, r6_old_sign, r6_sign};
  wire queue_rd_en;
  wire [5:0] queue_rd_addr;

  pud_ram_1r1w #(
      .DEPTH(64),
      .WIDTH(QUEUE_W)
  ) u_queue (
      .clk    (clk),
      .wr_en  (r6_valid),
      .wr_addr(queue_wr_addr_reg),
      .wr_data(queue_wr_data),
      .rd_en  (queue_rd_en),
      .rd_addr(queue_rd_addr),
      .rd_data(queue_rd_data)
  );

  always @(posedge clk) begin
    if (rq_clear) rq_base_reg <= 6'd0;
    else rq_base_reg <= rq_base_next;
    queue_wr_addr_reg <= (rq_clear ? 6'd0 : rq_base_next) + {1'b0, r5_write_slot};
  end

  // r + 7: new row of a finished layer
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
  assign check_wr_addr = r7_row;
  assign check_wr_data = new_row;

  // Old and new rows in layer order
  reg [2:0] oldq_wr_ptr_reg;
  reg [2:0] newq_wr_ptr_reg;
  reg [2:0] rowq_rd_ptr_reg;
  reg [4:0] newq_level_reg;
  wire rowq_rd_en;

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
  reg [5:0] wq_addr_reg;

  // Degrees padded to 64 layers, so the six-bit index never reads past them
  wire [64*5-1:0] degree_list = {{(18 * 5) {1'b0}}, act_degree};
  wire [4:0] wv_degree = degree_list[wv_ai_reg*5+:5];
  wire wv_layer_start = (wv_j_reg == 5'd0);
  wire wv_layer_end = (wv_j_reg == wv_degree - 5'd1);

  assign wv_go = wv_run_reg && (!wv_layer_start || newq_level_reg != 0);
  assign wv_iter_end = wv_layer_end && (wv_ai_reg == act_total - 6'd1);
  assign wv_iter = wv_iter_reg;

  assign rowq_rd_en = wv_go && wv_layer_start;
  assign queue_rd_en = wv_go;
  // wq_addr_reg follows wq_base_reg + wv_j_reg, so the queue tiles see a
  // register and not the sum.
  assign queue_rd_addr = wq_addr_reg;

  always @(posedge clk) begin
    if (!rst_n || flush || load_done) begin
      wv_run_reg      <= load_done;
      wv_ai_reg       <= 6'd0;
      wv_j_reg        <= 5'd0;
      wv_iter_reg     <= 6'd0;
      wq_base_reg     <= 6'd0;
      wq_addr_reg     <= 6'd0;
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
          wq_addr_reg <= wq_base_reg + wv_degree;
          if (wv_ai_reg == act_total - 6'd1) begin
            wv_ai_reg   <= 6'd0;
            wv_iter_reg <= wv_iter_reg + 6'd1;
            if (wv_iter_reg + 6'd1 == iter_limit) wv_run_reg <= 1'b0;
          end else begin
            wv_ai_reg <= wv_ai_reg + 6'd1;
          end
        end else begin
          wv_j_reg    <= wv_j_reg + 5'd1;
          wq_addr_reg <= wq_addr_reg + 6'd1;
        end
      end
    end
  end

endmodule
