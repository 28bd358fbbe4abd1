// Shift value remainder V mod Zc over three register stages
//
// Zc = odd x 2^tz with odd at most 15, so the remainder is the low tz bits of
// V beside (V >> tz) mod odd, and the inner remainder takes nine conditional
// subtractions of odd x 2^m, three per stage.
module pud_ldpc_rem (
    input  wire       clk,
    input  wire [8:0] v,
    input  wire [3:0] odd,
    input  wire [3:0] tz,
    output wire [8:0] rem
);

  // The subtractions are written out rather than called as a function,
  // because a function shared by three processes reads as a variable driven
  // from each of them in some front ends.

  // Stage 1
  reg [12:0] x1;
  reg [8:0] low1_reg;
  reg [12:0] x1_reg;
  reg [3:0] odd1_reg;
  reg [3:0] tz1_reg;

  always @* begin
    x1 = {4'd0, v >> tz};
    if (x1 >= ({9'd0, odd} << 8)) x1 = x1 - ({9'd0, odd} << 8);
    if (x1 >= ({9'd0, odd} << 7)) x1 = x1 - ({9'd0, odd} << 7);
    if (x1 >= ({9'd0, odd} << 6)) x1 = x1 - ({9'd0, odd} << 6);
  end

  always @(posedge clk) begin
    x1_reg   <= x1;
    low1_reg <= v & ((9'd1 << tz) - 9'd1);
    odd1_reg <= odd;
    tz1_reg  <= tz;
  end

  // Stage 2
  reg [12:0] x2;
  reg [12:0] x2_reg;
  reg [8:0] low2_reg;
  reg [3:0] odd2_reg;
  reg [3:0] tz2_reg;

  always @* begin
    x2 = x1_reg;
    if (x2 >= ({9'd0, odd1_reg} << 5)) x2 = x2 - ({9'd0, odd1_reg} << 5);
    if (x2 >= ({9'd0, odd1_reg} << 4)) x2 = x2 - ({9'd0, odd1_reg} << 4);
    if (x2 >= ({9'd0, odd1_reg} << 3)) x2 = x2 - ({9'd0, odd1_reg} << 3);
  end

  always @(posedge clk) begin
    x2_reg   <= x2;
    low2_reg <= low1_reg;
    odd2_reg <= odd1_reg;
    tz2_reg  <= tz1_reg;
  end

  // Stage 3
  reg [12:0] x3;
  reg [8:0] rem_reg;

  always @* begin
    x3 = x2_reg;
    if (x3 >= ({9'd0, odd2_reg} << 2)) x3 = x3 - ({9'd0, odd2_reg} << 2);
    if (x3 >= ({9'd0, odd2_reg} << 1)) x3 = x3 - ({9'd0, odd2_reg} << 1);
    if (x3 >= ({9'd0, odd2_reg} << 0)) x3 = x3 - ({9'd0, odd2_reg} << 0);
  end

  always @(posedge clk) begin
    rem_reg <= (x3[8:0] << tz2_reg) | low2_reg;
  end

  assign rem = rem_reg;

endmodule
