// Balanced adder tree over signed lanes
module pud_uci_rr_sum #(
    parameter LANES = 16,
    parameter IN_W  = 9,
    parameter OUT_W = 13
) (
    input  wire [LANES*IN_W-1:0] values,
    output wire [     OUT_W-1:0] sum
);

  localparam LEVELS = (LANES > 1) ? $clog2(LANES) : 1;
  localparam WIDTH = 1 << LEVELS;

  wire signed [OUT_W-1:0] node[0:2*WIDTH-2];

  genvar index;
  generate
    for (index = 0; index < WIDTH; index = index + 1) begin : g_leaf
      if (index < LANES) begin : g_value
        assign node[WIDTH-1+index] = {
          {(OUT_W - IN_W) {values[index*IN_W+IN_W-1]}}, values[index*IN_W+:IN_W]
        };
      end else begin : g_pad
        assign node[WIDTH-1+index] = {OUT_W{1'b0}};
      end
    end
    for (index = 0; index < WIDTH - 1; index = index + 1) begin : g_node
      assign node[index] = node[2*index+1] + node[2*index+2];
    end
  endgenerate

  assign sum = node[0];

endmodule
