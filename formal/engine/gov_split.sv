// The governor's backstop product taken in two byte halves equals the whole product
module gov_split (
    input wire        clk,
    input wire [ 7:0] blocks_before,
    input wire [14:0] slot_cost
);

  wire [22:0] whole = blocks_before * slot_cost;
  wire [15:0] low = blocks_before * slot_cost[7:0];
  wire [14:0] high = blocks_before * slot_cost[14:8];

  always @(*) assert (whole == {7'd0, low} + {high, 8'd0});

endmodule
