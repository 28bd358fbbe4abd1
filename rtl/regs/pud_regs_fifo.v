// Completion record FIFO with first-word fall-through
//
// Ports and timing are those of pud_fifo. The entry at the write pointer
// loads the offered word in every cycle that the FIFO has room, and a push
// only steps the pointer and the level. The write enables of the entries then
// come from registers alone, because the push is decided late in the cycle
// (the quiesce force waits for the idle level of every unit).
module pud_regs_fifo #(
    parameter WIDTH = 128,
    parameter DEPTH = 16,
    parameter LEVEL_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [  WIDTH-1:0] s_data,
    output wire               m_valid,
    input  wire               m_ready,
    output wire [  WIDTH-1:0] m_data,
    output wire [LEVEL_W-1:0] level
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [PTR_W-1:0] PTR_LAST = DEPTH[PTR_W-1:0] - 1'b1;
  localparam [LEVEL_W-1:0] LEVEL_FULL = DEPTH[LEVEL_W-1:0];

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [LEVEL_W-1:0] level_reg;

  wire room = level_reg != LEVEL_FULL;
  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  assign s_ready = rst_n && room;
  assign m_valid = rst_n && (level_reg != 0);
  assign m_data = mem[rd_ptr_reg];
  assign level = level_reg;

  function [PTR_W-1:0] ptr_inc;
    input [PTR_W-1:0] ptr;
    begin
      ptr_inc = (ptr >= PTR_LAST) ? {PTR_W{1'b0}} : ptr + 1'b1;
    end
  endfunction

  // Free entry at the write pointer
  // With room the write pointer names an entry that holds no word, even when
  // the FIFO is empty and the read pointer names it too, since m_valid is low
  // then.
  integer entry;
  always @(posedge clk) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (room && wr_ptr_reg == entry[PTR_W-1:0]) mem[entry] <= s_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      level_reg  <= {LEVEL_W{1'b0}};
    end else begin
      if (push) wr_ptr_reg <= ptr_inc(wr_ptr_reg);
      if (pop) rd_ptr_reg <= ptr_inc(rd_ptr_reg);
      if (push && !pop) level_reg <= level_reg + 1'b1;
      else if (pop && !push) level_reg <= level_reg - 1'b1;
    end
  end

endmodule
