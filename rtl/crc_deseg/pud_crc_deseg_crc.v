// CRC register advanced by 64 bits, bit 0 first
module pud_crc_deseg_crc #(
    parameter WIDTH = 24,
    parameter [WIDTH-1:0] POLY = 24'h800063
) (
    input  wire [WIDTH-1:0] state,
    input  wire [     63:0] data,
    output wire [WIDTH-1:0] next
);

  localparam IN_W = WIDTH + 64;

  // Inputs that reach one state bit after 64 steps. We form the masks at
  // elaboration so that every output bit is one balanced XOR tree instead of
  // a 64-step chain.
  function [IN_W-1:0] tap_mask;
    input integer target;
    reg [IN_W*WIDTH-1:0] taps;
    reg [IN_W-1:0] feedback;
    integer step;
    integer position;
    begin
      taps = {IN_W * WIDTH{1'b0}};
      for (position = 0; position < WIDTH; position = position + 1) begin
        taps[position*IN_W+position] = 1'b1;
      end
      for (step = 0; step < 64; step = step + 1) begin
        feedback = taps[(WIDTH-1)*IN_W+:IN_W];
        feedback[WIDTH+step] = ~feedback[WIDTH+step];
        for (position = WIDTH - 1; position > 0; position = position - 1) begin
          taps[position*IN_W+:IN_W] = taps[(position-1)*IN_W+:IN_W] ^
              (POLY[position] ? feedback : {IN_W{1'b0}});
        end
        taps[0+:IN_W] = POLY[0] ? feedback : {IN_W{1'b0}};
      end
      tap_mask = taps[target*IN_W+:IN_W];
    end
  endfunction

  genvar g;
  generate
    for (g = 0; g < WIDTH; g = g + 1) begin : g_bit
      localparam [IN_W-1:0] MASK = tap_mask(g);
      assign next[g] = ^({data, state} & MASK);
    end
  endgenerate

endmodule
