// Cyclic shift network
//
// Rotates the first zc lanes by s, out[j] = in[(j + s) mod zc], and clears the
// lanes at and above zc. A shift down by s and a shift up by zc - s run side by
// side over three register stages, and the last stage picks one per lane.
// The input is taken combinationally and the output is registered three
// cycles later.
module pud_shift #(
    parameter LANES = 384,
    parameter WIDTH = 10,
    parameter CTRL_W = $clog2(LANES + 1)
) (
    input  wire                   clk,
    input  wire [     CTRL_W-1:0] zc,
    input  wire [     CTRL_W-1:0] s,
    input  wire [LANES*WIDTH-1:0] in_data,
    output wire [LANES*WIDTH-1:0] out_data
);

  localparam VEC_W = LANES * WIDTH;
  localparam BITS = CTRL_W;
  localparam SPLIT1 = BITS / 3;
  localparam SPLIT2 = (2 * BITS) / 3;

  // Amounts
  wire [CTRL_W-1:0] up = zc - s;

  // Stage 1: low bits of both shifts
  reg [VEC_W-1:0] down1_reg;
  reg [VEC_W-1:0] up1_reg;
  // Kept in each network, because synthesis otherwise merges the lifting
  // size registers of the forward and backward networks, and the merged
  // copies drive both networks' lane masks on the engine's latest path.
  (* keep *) reg [CTRL_W-1:0] zc1_reg;
  reg [CTRL_W-1:0] s1_reg;
  reg [CTRL_W-1:0] up1_reg_amt;

  reg [VEC_W-1:0] down1;
  reg [VEC_W-1:0] up1;
  integer bit1;
  integer bit2;
  integer bit3;

  always @* begin
    down1 = in_data;
    up1   = in_data;
    for (bit1 = 0; bit1 < SPLIT1; bit1 = bit1 + 1) begin
      if (s[bit1]) down1 = down1 >> (WIDTH << bit1);
      if (up[bit1]) up1 = up1 << (WIDTH << bit1);
    end
  end

  always @(posedge clk) begin
    down1_reg   <= down1;
    up1_reg     <= up1;
    zc1_reg     <= zc;
    s1_reg      <= s;
    up1_reg_amt <= up;
  end

  // Stage 2: middle bits
  reg [VEC_W-1:0] down2_reg;
  reg [VEC_W-1:0] up2_reg;
  (* keep *) reg [CTRL_W-1:0] zc2_reg;
  reg [CTRL_W-1:0] s2_reg;
  reg [CTRL_W-1:0] up2_reg_amt;

  reg [VEC_W-1:0] down2;
  reg [VEC_W-1:0] up2;

  always @* begin
    down2 = down1_reg;
    up2   = up1_reg;
    for (bit2 = SPLIT1; bit2 < SPLIT2; bit2 = bit2 + 1) begin
      if (s1_reg[bit2]) down2 = down2 >> (WIDTH << bit2);
      if (up1_reg_amt[bit2]) up2 = up2 << (WIDTH << bit2);
    end
  end

  always @(posedge clk) begin
    down2_reg   <= down2;
    up2_reg     <= up2;
    zc2_reg     <= zc1_reg;
    s2_reg      <= s1_reg;
    up2_reg_amt <= up1_reg_amt;
  end

  // Stage 3: high bits, lane select and mask
  reg [VEC_W-1:0] down3;
  reg [VEC_W-1:0] up3;

  always @* begin
    down3 = down2_reg;
    up3   = up2_reg;
    for (bit3 = SPLIT2; bit3 < BITS; bit3 = bit3 + 1) begin
      if (s2_reg[bit3]) down3 = down3 >> (WIDTH << bit3);
      if (up2_reg_amt[bit3]) up3 = up3 << (WIDTH << bit3);
    end
  end

  wire [CTRL_W-1:0] split = zc2_reg - s2_reg;

  reg [VEC_W-1:0] out_reg;
  integer lane;

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (lane >= zc2_reg) out_reg[lane*WIDTH+:WIDTH] <= {WIDTH{1'b0}};
      else if (lane < split) out_reg[lane*WIDTH+:WIDTH] <= down3[lane*WIDTH+:WIDTH];
      else out_reg[lane*WIDTH+:WIDTH] <= up3[lane*WIDTH+:WIDTH];
    end
  end

  assign out_data = out_reg;

endmodule
