// HARQ block table: every announced block until its last write response
//
// Blocks enter in job order and leave in the same order once their last B
// response is back. Each entry records which older entries share its HARQ
// address, and its prefetch may not start until all of them have left, so a
// combining block always reads the write-back of every earlier block.
module pud_harq_hazard #(
    parameter BLOCKS   = 8,
    parameter BLOCK_W  = 3,
    parameter ADDR_W   = 40,
    parameter NLINES_W = 10,
    parameter SLOT_W   = 4
) (
    input wire clk,
    input wire rst_n,

    // block records
    input  wire                s_blk_valid,
    output wire                s_blk_ready,
    input  wire [  ADDR_W-1:0] s_blk_addr,
    input  wire [NLINES_W-1:0] s_blk_nlines,
    input  wire                s_blk_combine,
    input  wire                s_blk_harq4,
    input  wire [  SLOT_W-1:0] s_blk_slot,

    // prefetch pointer
    output wire                rd_valid,
    output wire [  ADDR_W-1:0] rd_addr,
    output wire [NLINES_W-1:0] rd_nlines,
    output wire                rd_combine,
    output wire                rd_harq4,
    output wire                rd_blocked,
    input  wire                rd_advance,

    // combine pointer
    output wire                cmb_valid,
    output wire [  ADDR_W-1:0] cmb_addr,
    output wire [NLINES_W-1:0] cmb_nlines,
    output wire                cmb_combine,
    output wire                cmb_harq4,
    output wire [  SLOT_W-1:0] cmb_slot,
    input  wire                cmb_advance,

    // retirement
    input  wire              retire,
    output wire [SLOT_W-1:0] head_slot,
    output wire              empty
);

  localparam PTR_W = BLOCK_W + 1;

  reg [ADDR_W-1:0] addr_reg[0:BLOCKS-1];
  reg [NLINES_W-1:0] nlines_reg[0:BLOCKS-1];
  reg [BLOCKS-1:0] combine_reg;
  reg [BLOCKS-1:0] harq4_reg;
  reg [SLOT_W-1:0] slot_reg[0:BLOCKS-1];
  reg [BLOCKS-1:0] valid_reg;
  reg [BLOCKS-1:0] dep_reg[0:BLOCKS-1];

  reg [PTR_W-1:0] tail_reg;
  reg [PTR_W-1:0] rd_reg;
  reg [PTR_W-1:0] cmb_reg;
  reg [PTR_W-1:0] head_reg;

  reg [ADDR_W-1:0] cmb_addr_reg;
  reg [NLINES_W-1:0] cmb_nlines_reg;
  reg cmb_combine_reg;
  reg cmb_harq4_reg;
  reg [SLOT_W-1:0] cmb_slot_reg;

  wire [BLOCK_W-1:0] tail_index = tail_reg[BLOCK_W-1:0];
  wire [BLOCK_W-1:0] rd_index = rd_reg[BLOCK_W-1:0];
  wire [BLOCK_W-1:0] cmb_index = cmb_reg[BLOCK_W-1:0];
  wire [BLOCK_W-1:0] head_index = head_reg[BLOCK_W-1:0];

  wire full = (tail_reg[BLOCK_W] != head_reg[BLOCK_W]) && (tail_index == head_index);
  wire push = s_blk_valid && s_blk_ready;

  assign s_blk_ready = rst_n && !full;
  assign empty = (tail_reg == head_reg);

  // Pointer outputs
  assign rd_valid = (rd_reg != tail_reg);
  assign rd_addr = addr_reg[rd_index];
  assign rd_nlines = nlines_reg[rd_index];
  assign rd_combine = combine_reg[rd_index];
  assign rd_harq4 = harq4_reg[rd_index];
  assign rd_blocked = |dep_reg[rd_index];

  assign cmb_valid = (cmb_reg != tail_reg);
  assign cmb_addr = cmb_addr_reg;
  assign cmb_nlines = cmb_nlines_reg;
  assign cmb_combine = cmb_combine_reg;
  assign cmb_harq4 = cmb_harq4_reg;
  assign cmb_slot = cmb_slot_reg;

  assign head_slot = slot_reg[head_index];

  // Older entries on the same region; a retiring entry no longer counts
  reg [BLOCKS-1:0] match;
  integer i;
  always @(*) begin
    for (i = 0; i < BLOCKS; i = i + 1) begin
      match[i] = valid_reg[i] && !(retire && (head_index == i[BLOCK_W-1:0])) && (addr_reg[i] == s_blk_addr);
    end
  end

  // Entry payload
  always @(posedge clk) begin
    if (push) begin
      addr_reg[tail_index]   <= s_blk_addr;
      nlines_reg[tail_index] <= s_blk_nlines;
      slot_reg[tail_index]   <= s_blk_slot;
    end
  end

  // Combine pointer fields
  //
  // The entry at the combine pointer is copied into registers, so the combine
  // start never waits on the table decode. Both candidates, the entry at the
  // pointer and the one after it, are read from the registered pointer with
  // the record being pushed in their place, and the late advance only picks one.
  wire [BLOCK_W-1:0] cmb_step_index = cmb_index + 1'b1;
  wire stay_push = push && (tail_index == cmb_index);
  wire step_push = push && (tail_index == cmb_step_index);

  wire [ADDR_W-1:0] stay_addr = stay_push ? s_blk_addr : addr_reg[cmb_index];
  wire [NLINES_W-1:0] stay_nlines = stay_push ? s_blk_nlines : nlines_reg[cmb_index];
  wire stay_combine = stay_push ? s_blk_combine : combine_reg[cmb_index];
  wire stay_harq4 = stay_push ? s_blk_harq4 : harq4_reg[cmb_index];
  wire [ADDR_W-1:0] step_addr = step_push ? s_blk_addr : addr_reg[cmb_step_index];
  wire [NLINES_W-1:0] step_nlines = step_push ? s_blk_nlines : nlines_reg[cmb_step_index];
  wire step_combine = step_push ? s_blk_combine : combine_reg[cmb_step_index];
  wire step_harq4 = step_push ? s_blk_harq4 : harq4_reg[cmb_step_index];
  wire [SLOT_W-1:0] stay_slot = stay_push ? s_blk_slot : slot_reg[cmb_index];
  wire [SLOT_W-1:0] step_slot = step_push ? s_blk_slot : slot_reg[cmb_step_index];

  always @(posedge clk) begin
    cmb_addr_reg   <= cmb_advance ? step_addr : stay_addr;
    cmb_nlines_reg <= cmb_advance ? step_nlines : stay_nlines;
    cmb_slot_reg   <= cmb_advance ? step_slot : stay_slot;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cmb_combine_reg <= 1'b0;
      cmb_harq4_reg   <= 1'b0;
    end else begin
      cmb_combine_reg <= cmb_advance ? step_combine : stay_combine;
      cmb_harq4_reg   <= cmb_advance ? step_harq4 : stay_harq4;
    end
  end

  // Control state
  integer j;
  always @(posedge clk) begin
    if (!rst_n) begin
      tail_reg    <= {PTR_W{1'b0}};
      rd_reg      <= {PTR_W{1'b0}};
      cmb_reg     <= {PTR_W{1'b0}};
      head_reg    <= {PTR_W{1'b0}};
      valid_reg   <= {BLOCKS{1'b0}};
      combine_reg <= {BLOCKS{1'b0}};
      harq4_reg   <= {BLOCKS{1'b0}};
      for (j = 0; j < BLOCKS; j = j + 1) begin
        dep_reg[j] <= {BLOCKS{1'b0}};
      end
    end else begin
      if (retire) begin
        valid_reg[head_index] <= 1'b0;
        for (j = 0; j < BLOCKS; j = j + 1) begin
          dep_reg[j][head_index] <= 1'b0;
        end
        head_reg <= head_reg + 1'b1;
      end
      if (push) begin
        valid_reg[tail_index]   <= 1'b1;
        combine_reg[tail_index] <= s_blk_combine;
        harq4_reg[tail_index]   <= s_blk_harq4;
        dep_reg[tail_index]     <= match;
        tail_reg                <= tail_reg + 1'b1;
      end
      if (rd_advance) rd_reg <= rd_reg + 1'b1;
      if (cmb_advance) cmb_reg <= cmb_reg + 1'b1;
    end
  end

endmodule
