// Shift network against rotation modulo Zc, for every Zc and s
module shift_formal #(
    parameter LANES = 8,
    parameter WIDTH = 2,
    parameter CTRL_W = $clog2(LANES + 1)
) (
    input wire                   clk,
    input wire [     CTRL_W-1:0] zc,
    input wire [     CTRL_W-1:0] s,
    input wire [LANES*WIDTH-1:0] in_data
);

  wire [LANES*WIDTH-1:0] out_data;

  pud_shift #(
      .LANES(LANES),
      .WIDTH(WIDTH)
  ) dut (
      .clk     (clk),
      .zc      (zc),
      .s       (s),
      .in_data (in_data),
      .out_data(out_data)
  );

  always @* assume (zc >= 2 && zc <= LANES && s < zc);

  // Reference rotation
  reg [LANES*WIDTH-1:0] rotated;
  integer lane;
  reg [CTRL_W:0] source;
  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      source = lane + s;
      if (source >= zc) source = source - zc;
      rotated[lane*WIDTH+:WIDTH] = (lane < zc) ? in_data[source*WIDTH+:WIDTH] : {WIDTH{1'b0}};
    end
  end

  reg [LANES*WIDTH-1:0] expect_reg[0:2];
  reg [1:0] age_reg = 2'd0;

  always @(posedge clk) begin
    expect_reg[0] <= rotated;
    expect_reg[1] <= expect_reg[0];
    expect_reg[2] <= expect_reg[1];
    if (age_reg != 2'd3) age_reg <= age_reg + 2'd1;
  end

  always @(posedge clk) begin
    if (age_reg == 2'd3) assert (out_data == expect_reg[2]);
  end

endmodule
