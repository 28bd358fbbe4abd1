// Combine order proof for pud_harq: two IDs, two-line bursts, blocks of one to three lines
`include "pud_defs.vh"

module harq_formal (
    input wire       clk,
    input wire       blk_valid_in,
    input wire       blk_region_in,
    input wire       blk_combine_in,
    input wire [1:0] blk_lines_in,
    input wire       cbl_valid_in,
    input wire       cbl_touched_in,
    input wire       ld_ready_in,
    input wire       arready_in,
    input wire       r_valid_in,
    input wire       r_id_in,
    input wire       awready_in,
    input wire       wready_in,
    input wire       b_valid_in,
    input wire       quiesce_in
);

  localparam ADDR_W = 12;
  localparam LINE_W = 16;

  // Reset in the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  function [7:0] tag;
    input [ADDR_W-1:0] addr;
    begin
      tag = {5'd0, addr[9], addr[2:1]};
    end
  endfunction

  function [ADDR_W-1:0] region;
    input sel;
    begin
      region = sel ? 12'h200 : 12'h0;
    end
  endfunction

  // Block records straight from the inputs, held while stalled
  wire blk_v = blk_valid_in;
  wire blk_region = blk_region_in;
  wire blk_combine = blk_combine_in;
  wire [1:0] blk_lines = blk_lines_in;
  wire s_blk_ready;
  wire [`PUD_HBLK_W-1:0] s_blk_data;
  wire blk_take = blk_v && s_blk_ready;

  assign s_blk_data[`PUD_HBLK_SLOT] = 4'd0;
  assign s_blk_data[`PUD_HBLK_CB] = 8'd0;
  assign s_blk_data[`PUD_HBLK_ADDR] = {{(`PUD_ADDR_W - ADDR_W) {1'b0}}, region(blk_region)};
  assign s_blk_data[`PUD_HBLK_NLINES] = {{(`PUD_NLINES_W - 2) {1'b0}}, blk_lines};
  assign s_blk_data[`PUD_HBLK_COMBINE] = blk_combine;
  assign s_blk_data[`PUD_HBLK_LAST_CB] = 1'b1;

  reg blk_stall;
  reg [3:0] blk_held;
  always @(posedge clk) begin
    blk_stall <= rst_n && blk_v && !s_blk_ready;
    blk_held  <= {blk_region, blk_combine, blk_lines};
  end

  // Accepted blocks, from record to last output line
  reg [3:0] exp_region;
  reg [3:0] exp_combine;
  reg [1:0] exp_lines[0:3];
  reg [1:0] exp_tail;
  reg [1:0] exp_head;
  reg [2:0] exp_count;
  reg [1:0] cbl_head;
  reg [2:0] cbl_blocks;

  // New lines, once their record is taken, carry their sequence number in value 0
  wire cbl_v = cbl_valid_in && (cbl_blocks != 3'd0);
  wire cbl_touched = cbl_touched_in;
  reg [5:0] cbl_seq;
  reg [1:0] cbl_line;
  wire s_cbl_ready;
  wire cbl_take = cbl_v && s_cbl_ready;
  wire cbl_last = (cbl_line == exp_lines[cbl_head] - 1'b1);
  wire cbl_block_done = cbl_take && cbl_last;

  reg cbl_stall;
  reg cbl_touched_held;
  always @(posedge clk) begin
    cbl_stall        <= rst_n && cbl_v && !s_cbl_ready;
    cbl_touched_held <= cbl_touched;
    if (!rst_n) begin
      cbl_seq  <= 6'd0;
      cbl_line <= 2'd0;
    end else if (cbl_take) begin
      cbl_seq  <= cbl_seq + 1'b1;
      cbl_line <= cbl_last ? 2'd0 : cbl_line + 1'b1;
    end
  end

  // Memory: every read returns the tag of its line address in value 1
  wire arvalid;
  wire arid;
  wire [ADDR_W-1:0] araddr;
  wire [7:0] arlen;
  reg [1:0] open;
  reg [ADDR_W-1:0] beat_addr[0:1];
  reg [1:0] beats_left[0:1];

  wire rvalid = r_valid_in && open[r_id_in];
  wire rready;
  wire [LINE_W-1:0] rdata = {tag(beat_addr[r_id_in]), 8'd0};
  wire rlast = (beats_left[r_id_in] == 2'd1);

  always @(posedge clk) begin
    if (!rst_n) begin
      open <= 2'b00;
    end else begin
      if (rvalid && rready) begin
        beat_addr[r_id_in]  <= beat_addr[r_id_in] + 2'd2;
        beats_left[r_id_in] <= beats_left[r_id_in] - 1'b1;
        if (beats_left[r_id_in] == 2'd1) open[r_id_in] <= 1'b0;
      end
      if (arvalid && arready_in) begin
        open[arid]       <= 1'b1;
        beat_addr[arid]  <= araddr;
        beats_left[arid] <= arlen[1:0] + 1'b1;
      end
    end
  end

  // Writes: B after the burst's last W beat and its AW
  wire awvalid;
  wire wvalid;
  wire wlast;
  wire bready;
  reg [2:0] aw_done;
  reg [2:0] w_done;
  reg [2:0] b_done;
  wire bvalid = b_valid_in && (aw_done != b_done) && (w_done != b_done);

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_done <= 3'd0;
      w_done  <= 3'd0;
      b_done  <= 3'd0;
    end else begin
      if (awvalid && awready_in) aw_done <= aw_done + 1'b1;
      if (wvalid && wready_in && wlast) w_done <= w_done + 1'b1;
      if (bvalid && bready) b_done <= b_done + 1'b1;
    end
  end

  wire ld_valid;
  wire [LINE_W-1:0] ld_data;
  wire ld_last;

  pud_harq #(
      .ADDR_W    (ADDR_W),
      .NLINES_W  (2),
      .LINE_LLRS (2),
      .ID_W      (1),
      .BURST_W   (1),
      .BLOCKS    (2),
      .BLOCK_W   (1),
      .LD_DEPTH  (2),
      .WQ_DEPTH  (4),
      .CMD_DEPTH (2),
      .COMP_DEPTH(4)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_blk_valid       (blk_v),
      .s_blk_ready       (s_blk_ready),
      .s_blk_data        (s_blk_data),
      .s_cbl_valid       (cbl_v),
      .s_cbl_ready       (s_cbl_ready),
      .s_cbl_data        ({8'd0, 2'd0, cbl_seq}),
      .s_cbl_touched     (cbl_touched),
      .s_cbl_last        (cbl_last),
      .m_ld_valid        (ld_valid),
      .m_ld_ready        (ld_ready_in),
      .m_ld_data         (ld_data),
      .m_ld_last         (ld_last),
      .m_axi_harq_awvalid(awvalid),
      .m_axi_harq_awready(awready_in),
      .m_axi_harq_awid   (),
      .m_axi_harq_awaddr (),
      .m_axi_harq_awlen  (),
      .m_axi_harq_awsize (),
      .m_axi_harq_awburst(),
      .m_axi_harq_wvalid (wvalid),
      .m_axi_harq_wready (wready_in),
      .m_axi_harq_wdata  (),
      .m_axi_harq_wstrb  (),
      .m_axi_harq_wlast  (wlast),
      .m_axi_harq_bvalid (bvalid),
      .m_axi_harq_bready (bready),
      .m_axi_harq_bid    (1'b0),
      .m_axi_harq_bresp  (2'b00),
      .m_axi_harq_arvalid(arvalid),
      .m_axi_harq_arready(arready_in),
      .m_axi_harq_arid   (arid),
      .m_axi_harq_araddr (araddr),
      .m_axi_harq_arlen  (arlen),
      .m_axi_harq_arsize (),
      .m_axi_harq_arburst(),
      .m_axi_harq_rvalid (rvalid),
      .m_axi_harq_rready (rready),
      .m_axi_harq_rid    (r_id_in),
      .m_axi_harq_rdata  (rdata),
      .m_axi_harq_rresp  (2'b00),
      .m_axi_harq_rlast  (rlast),
      .err_valid         (),
      .err_slot          (),
      .err_flags         (),
      .stray_valid       (),
      .axi_err           (),
      // Quiesce drops reads on purpose, so the proof covers normal operation
      // and the quiesce test and bound checker cover the rest
      .quiesce           (1'b0),
      .idle              ()
  );

  // Expected source of every output line
  reg [5:0] ld_seq;
  reg [1:0] ld_line;

  wire exp_valid = (exp_count != 3'd0);
  wire [7:0] exp_old = exp_combine[exp_head] ? tag(
      region(exp_region[exp_head]) + {ld_line, 1'b0}
  ) : 8'd0;
  wire ld_take = ld_valid && ld_ready_in;
  wire ld_block_last = (ld_line == exp_lines[exp_head] - 1'b1);
  wire ld_block_done = ld_take && ld_block_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      exp_head   <= 2'd0;
      exp_tail   <= 2'd0;
      exp_count  <= 3'd0;
      cbl_head   <= 2'd0;
      cbl_blocks <= 3'd0;
      ld_seq     <= 6'd0;
      ld_line    <= 2'd0;
    end else begin
      if (ld_take) begin
        ld_seq  <= ld_seq + 1'b1;
        ld_line <= ld_block_done ? 2'd0 : ld_line + 1'b1;
      end
      if (ld_block_done) exp_head <= exp_head + 1'b1;
      if (cbl_block_done) cbl_head <= cbl_head + 1'b1;
      if (blk_take) begin
        exp_region[exp_tail]  <= blk_region;
        exp_combine[exp_tail] <= blk_combine;
        exp_lines[exp_tail]   <= blk_lines;
        exp_tail              <= exp_tail + 1'b1;
      end
      exp_count  <= exp_count + {2'b0, blk_take} - {2'b0, ld_block_done};
      cbl_blocks <= cbl_blocks + {2'b0, blk_take} - {2'b0, cbl_block_done};
    end
  end

  // Every line leaves once, in order, with the old line of its own address
  always @(posedge clk) begin
    if (rst_n && ld_take) begin
      assert (exp_valid);
      assert (ld_data[5:0] == ld_seq);
      assert (ld_data[15:8] == exp_old);
      assert (ld_last == ld_block_last);
    end
    if (rst_n && arvalid && arready_in) assert (!open[arid]);
  end

  // Offers are held until taken, blocks have one to three lines, and four
  // blocks in flight are enough here
  always @(*) begin
    assume (blk_lines_in != 2'd0);
    if (blk_stall) assume (blk_v && {blk_region, blk_combine, blk_lines} == blk_held);
    if (cbl_stall) assume (cbl_v && cbl_touched == cbl_touched_held);
    if (rst_n) assume (exp_count != 3'd4 || !blk_v);
  end

endmodule
