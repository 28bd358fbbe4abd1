// Shift network output against rotation modulo Zc
module pud_shift_chk #(
    parameter LANES = 384,
    parameter WIDTH = 10,
    parameter CTRL_W = $clog2(LANES + 1)
) (
    input wire                   clk,
    input wire [     CTRL_W-1:0] zc,
    input wire [     CTRL_W-1:0] s,
    input wire [LANES*WIDTH-1:0] in_data,
    input wire [LANES*WIDTH-1:0] out_data
);

  function automatic [LANES*WIDTH-1:0] rotate(input [LANES*WIDTH-1:0] data,
                                              input [CTRL_W-1:0] size, input [CTRL_W-1:0] amount);
    int source;
    for (int lane = 0; lane < LANES; lane++) begin
      source = lane + amount;
      if (source >= size) source -= size;
      rotate[lane*WIDTH+:WIDTH] = (lane < size) ? data[source*WIDTH+:WIDTH] : '0;
    end
  endfunction

  wire legal = !$isunknown({zc, s}) && zc >= 2 && zc <= LANES && s < zc;
  logic [LANES*WIDTH-1:0] expected;
  always_comb expected = legal ? rotate(in_data, zc, s) : '0;

  a_rotation :
  assert property (@(posedge clk) $past(legal, 3) |-> out_data === $past(expected, 3))
  else $error("pud_shift: output is not the rotation of the input");

endmodule
