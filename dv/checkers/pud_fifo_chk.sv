// FIFO occupancy and ordering
module pud_fifo_chk #(
    parameter WIDTH = 32,
    parameter DEPTH = 4,
    parameter LEVEL_W = $clog2(DEPTH + 1)
) (
    input wire               clk,
    input wire               rst_n,
    input wire               s_valid,
    input wire               s_ready,
    input wire [  WIDTH-1:0] s_data,
    input wire               m_valid,
    input wire               m_ready,
    input wire [  WIDTH-1:0] m_data,
    input wire [LEVEL_W-1:0] level
);

  // Shadow queue of accepted words
  logic [WIDTH-1:0] shadow[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow.delete();
    end else begin
      if (m_valid && m_ready) begin
        a_pop_order : assert (shadow.size() > 0 && m_data == shadow[0])
        else $error("pud_fifo: popped word out of order");
        if (shadow.size() > 0) void'(shadow.pop_front());
      end
      if (s_valid && s_ready) shadow.push_back(s_data);
    end
  end

  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) level <= DEPTH)
  else $error("pud_fifo: level above depth");

  a_full_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) (level == DEPTH) |-> !s_ready)
  else $error("pud_fifo: ready while full");

  a_empty_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (level == 0) |-> !m_valid)
  else $error("pud_fifo: valid while empty");

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) level == DEPTH);

endmodule
