// HARQ reorder buffer: one slot of BURST lines per read ID
//
// R beats land in the slot of their ID in beat order, so bursts may return in
// any order across IDs. A burst opens when its AR is accepted, and a beat whose
// ID has no open burst is accepted and dropped as a stray. A slot stays busy
// until its consumer has used its last line, because the read issue hands the
// ID out again as soon as it is free. Slots of resume reads are marked, and
// the resume stream looks them up through a port of its own.
module pud_harq_rob #(
    parameter ID_COUNT = 32,
    parameter ID_W = 5,
    parameter BURST_W = 4,
    parameter LINE_W = 256
) (
    input wire clk,
    input wire rst_n,

    // allocation by the read issue, then AR acceptance
    input wire             alloc,
    input wire [ ID_W-1:0] alloc_cmb_id,
    input wire [ ID_W-1:0] alloc_res_id,
    input wire [BURST_W:0] alloc_beats,
    input wire             alloc_resume,
    input wire             accept,
    input wire [ ID_W-1:0] accept_id,

    // R channel
    input  wire              m_axi_rvalid,
    output wire              m_axi_rready,
    input  wire [  ID_W-1:0] m_axi_rid,
    input  wire [LINE_W-1:0] m_axi_rdata,
    // Only the error bit of rresp counts, and the beat count closes a burst, so
    // rlast is left to the checker
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       1:0] m_axi_rresp,
    input  wire              m_axi_rlast,
    /* verilator lint_on UNUSEDSIGNAL */

    // combine side
    input  wire [   ID_W-1:0] line_id,
    input  wire [BURST_W-1:0] line_beat,
    input  wire [   ID_W-1:0] ram_id,
    input  wire [BURST_W-1:0] ram_beat,
    output wire               line_ready,
    output wire               line_error,
    input  wire               line_read,
    output wire [ LINE_W-1:0] line_data,
    input  wire               free,

    // resume stream side; the RAM read port is shared with the combine
    input  wire [   ID_W-1:0] res_id,
    input  wire [BURST_W-1:0] res_beat,
    input  wire               res_read,
    output wire               res_ready,
    output wire               res_busy,
    input  wire               res_free,

    output wire [ID_COUNT-1:0] slot_busy,
    output wire [ID_COUNT-1:0] slot_resume,
    output wire                line_busy,
    output wire                outstanding,
    output wire                r_stray,
    output wire                r_close,
    output wire                r_error,
    output wire [    ID_W-1:0] r_id
);

  localparam ROB_W = ID_W + BURST_W;

  reg [ID_COUNT-1:0] busy_reg;
  reg [ID_COUNT-1:0] open_reg;
  reg [ID_COUNT-1:0] error_reg;
  reg [BURST_W:0] count_reg[0:ID_COUNT-1];
  reg [BURST_W:0] beats_reg[0:ID_COUNT-1];
  reg [ID_COUNT-1:0] final_reg;
  reg [ID_COUNT-1:0] resume_reg;

  // R beats are registered first, with the open state of their ID as it was
  // when they arrived. A burst closed by the beat in the stage counts as
  // closed, and one opened in the same cycle does not count yet.
  reg beat_valid_reg;
  reg beat_open_reg;
  reg [ID_W-1:0] beat_id_reg;
  reg beat_error_reg;
  reg [LINE_W-1:0] beat_data_reg;

  wire r_beat = m_axi_rvalid && m_axi_rready;
  wire r_take = beat_valid_reg && beat_open_reg;
  wire [BURST_W-1:0] r_index = count_reg[beat_id_reg][BURST_W-1:0];
  wire r_final = r_take && final_reg[beat_id_reg];
  wire arrive_open = open_reg[m_axi_rid] && !(r_final && (beat_id_reg == m_axi_rid));

  assign m_axi_rready = rst_n;
  assign r_stray = beat_valid_reg && !beat_open_reg;

  always @(posedge clk) begin
    if (!rst_n) beat_valid_reg <= 1'b0;
    else beat_valid_reg <= r_beat;
  end

  always @(posedge clk) begin
    if (r_beat) begin
      beat_open_reg  <= arrive_open;
      beat_id_reg    <= m_axi_rid;
      beat_error_reg <= m_axi_rresp[1];
      beat_data_reg  <= m_axi_rdata;
    end
  end

  // A failed beat reads as zeros
  wire [LINE_W-1:0] write_data = beat_error_reg ? {LINE_W{1'b0}} : beat_data_reg;
  wire [ ROB_W-1:0] write_addr = {beat_id_reg, r_index};

  wire read_en = line_read || res_read;
  wire [ROB_W-1:0] read_addr = res_read ? {res_id, res_beat} : {ram_id, ram_beat};

  // Above one macro's depth the buffer is split into rows of our own, and
  // the row of the last read is held in one register per slice of the line.
  // A single row register would drive every bit of the line's select and set
  // the combine's timing behind it. The copies are kept, or synthesis merges
  // them.
  localparam ROB_DEPTH = ID_COUNT << BURST_W;
  localparam ROW_DEPTH = 128;

  generate
    if (ROB_DEPTH > ROW_DEPTH) begin : g_split
      localparam ROWS = ROB_DEPTH / ROW_DEPTH;
      localparam ROW_W = $clog2(ROWS);
      localparam ROW_ADDR_W = ROB_W - ROW_W;
      localparam SLICES = 8;
      localparam SLICE_W = LINE_W / SLICES;

      wire [ROW_W-1:0] write_row = write_addr[ROB_W-1:ROW_ADDR_W];
      wire [ROW_W-1:0] read_row = read_addr[ROB_W-1:ROW_ADDR_W];
      wire [LINE_W-1:0] row_data[0:ROWS-1];

      genvar row;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        pud_ram_1r1w #(
            .DEPTH(ROW_DEPTH),
            .WIDTH(LINE_W)
        ) u_ram (
            .clk    (clk),
            .wr_en  (r_take && (write_row == row)),
            .wr_addr(write_addr[ROW_ADDR_W-1:0]),
            .wr_data(write_data),
            .rd_en  (read_en && (read_row == row)),
            .rd_addr(read_addr[ROW_ADDR_W-1:0]),
            .rd_data(row_data[row])
        );
      end

      genvar slice;
      for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
        (* keep *) reg [ROW_W-1:0] row_reg;

        always @(posedge clk) begin
          if (read_en) row_reg <= read_row;
        end

        assign line_data[slice*SLICE_W+:SLICE_W] = row_data[row_reg][slice*SLICE_W+:SLICE_W];
      end
    end else begin : g_whole
      pud_ram_1r1w #(
          .DEPTH(ROB_DEPTH),
          .WIDTH(LINE_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (r_take),
          .wr_addr(write_addr),
          .wr_data(write_data),
          .rd_en  (read_en),
          .rd_addr(read_addr),
          .rd_data(line_data)
      );
    end
  endgenerate

  // A slot counts for a consumer only while it holds that consumer's burst
  assign line_busy   = busy_reg[line_id] && !resume_reg[line_id];
  assign line_ready  = line_busy && (count_reg[line_id] > {1'b0, line_beat});
  assign line_error  = error_reg[line_id];
  assign res_busy    = busy_reg[res_id] && resume_reg[res_id];
  assign res_ready   = res_busy && (count_reg[res_id] > {1'b0, res_beat});
  assign slot_busy   = busy_reg;
  assign slot_resume = resume_reg;
  assign outstanding = (|open_reg) || beat_valid_reg;
  assign r_close     = r_final;
  assign r_error     = r_take && beat_error_reg;
  assign r_id        = beat_id_reg;

  // Slot state; each slot works out its own next count and whether its next
  // beat is the last, so the R path only selects one bit per slot
  genvar slot;
  generate
    for (slot = 0; slot < ID_COUNT; slot = slot + 1) begin : g_slot
      wire take = r_take && (beat_id_reg == slot);
      wire [BURST_W:0] count_next = count_reg[slot] + 1'b1;
      wire [BURST_W:0] count_after = count_reg[slot] + {{(BURST_W - 1) {1'b0}}, 2'd2};

      always @(posedge clk) begin
        if (!rst_n) begin
          busy_reg[slot]   <= 1'b0;
          resume_reg[slot] <= 1'b0;
          open_reg[slot]   <= 1'b0;
          error_reg[slot]  <= 1'b0;
          final_reg[slot]  <= 1'b0;
          count_reg[slot]  <= {(BURST_W + 1) {1'b0}};
          beats_reg[slot]  <= {(BURST_W + 1) {1'b0}};
        end else begin
          if (take) begin
            count_reg[slot] <= count_next;
            final_reg[slot] <= (count_after == beats_reg[slot]);
            if (beat_error_reg) error_reg[slot] <= 1'b1;
            if (final_reg[slot]) open_reg[slot] <= 1'b0;
          end
          if (free && (line_id == slot)) busy_reg[slot] <= 1'b0;
          if (res_free && (res_id == slot)) busy_reg[slot] <= 1'b0;
          if (accept && (accept_id == slot)) open_reg[slot] <= 1'b1;
          // Both candidate IDs are compared ahead of the issue choice, which
          // comes late from the prefetch pointer's table entry
          if (alloc && (alloc_resume ? (alloc_res_id == slot) : (alloc_cmb_id == slot))) begin
            busy_reg[slot]   <= 1'b1;
            resume_reg[slot] <= alloc_resume;
            error_reg[slot]  <= 1'b0;
            final_reg[slot]  <= (alloc_beats == 1);
            count_reg[slot]  <= {(BURST_W + 1) {1'b0}};
            beats_reg[slot]  <= alloc_beats;
          end
        end
      end
    end
  endgenerate

endmodule
