// Flop FIFO with first-word fall-through
module pud_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 4,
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
  localparam ENTRIES = 1 << PTR_W;
  localparam [PTR_W-1:0] PTR_LAST = DEPTH[PTR_W-1:0] - 1'b1;
  localparam [LEVEL_W-1:0] LEVEL_FULL = DEPTH[LEVEL_W-1:0];

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  wire [WIDTH-1:0] read_word[0:ENTRIES-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [LEVEL_W-1:0] level_reg;

  wire room = (level_reg != LEVEL_FULL);
  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // Both level steps come from the register, and the late handshake only
  // picks one at the end
  (* keep *) wire [LEVEL_W-1:0] level_up = level_reg + 1'b1;
  (* keep *) wire [LEVEL_W-1:0] level_down = level_reg - 1'b1;

  assign s_ready = rst_n && room;
  assign m_valid = rst_n && (level_reg != 0);
  assign m_data = read_word[rd_ptr_reg];
  assign level = level_reg;

  // A pointer past the last entry, which only a power-up without reset gives,
  // wraps on its next step like the last one
  function [PTR_W-1:0] ptr_inc;
    input [PTR_W-1:0] ptr;
    begin
      ptr_inc = (ptr >= PTR_LAST) ? {PTR_W{1'b0}} : ptr + 1'b1;
    end
  endfunction

  // Entry that a read index names; one past the end drops the select bits of
  // the missing half at each level of the mux tree
  function automatic integer fold_index;
    input integer index;
    integer bit_pos;
    begin
      fold_index = 0;
      for (bit_pos = PTR_W - 1; bit_pos >= 0; bit_pos = bit_pos - 1) begin
        if (index[bit_pos] && (fold_index + (1 << bit_pos) < DEPTH)) begin
          fold_index = fold_index + (1 << bit_pos);
        end
      end
    end
  endfunction

  // Read mux padded to a power of two, so every pointer value reads a real
  // entry at no more mux than the plain read
  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_read
      assign read_word[entry] = mem[fold_index(entry)];
    end
  endgenerate

  // The free entry at the write pointer loads in every cycle with room, and a
  // push only steps the pointer. The storage enables then come from registers,
  // not from the handshake, which arrives late behind the reset gating. While
  // empty, m_data therefore follows s_data with m_valid low.
  always @(posedge clk) begin
    if (room) mem[wr_ptr_reg] <= s_data;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      level_reg  <= {LEVEL_W{1'b0}};
    end else begin
      if (push) wr_ptr_reg <= ptr_inc(wr_ptr_reg);
      if (pop) rd_ptr_reg <= ptr_inc(rd_ptr_reg);
      if (push && !pop) level_reg <= level_up;
      else if (pop && !push) level_reg <= level_down;
    end
  end

endmodule
