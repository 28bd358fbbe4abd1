// Smallest lifting size at or above a bound, 38.212 Table 5.3.2-1
module pud_fe_lifting (
    input  wire        clk,
    input  wire [10:0] zmin,
    output wire        found,
    output wire [ 8:0] zc,
    output wire [ 2:0] ils
);

  localparam SIZES = 51;

  // Sizes in ascending order with their set index
  function [11:0] lifting_entry;
    input integer index;
    begin
      case (index)
        0: lifting_entry = {3'd0, 9'd2};
        1: lifting_entry = {3'd1, 9'd3};
        2: lifting_entry = {3'd0, 9'd4};
        3: lifting_entry = {3'd2, 9'd5};
        4: lifting_entry = {3'd1, 9'd6};
        5: lifting_entry = {3'd3, 9'd7};
        6: lifting_entry = {3'd0, 9'd8};
        7: lifting_entry = {3'd4, 9'd9};
        8: lifting_entry = {3'd2, 9'd10};
        9: lifting_entry = {3'd5, 9'd11};
        10: lifting_entry = {3'd1, 9'd12};
        11: lifting_entry = {3'd6, 9'd13};
        12: lifting_entry = {3'd3, 9'd14};
        13: lifting_entry = {3'd7, 9'd15};
        14: lifting_entry = {3'd0, 9'd16};
        15: lifting_entry = {3'd4, 9'd18};
        16: lifting_entry = {3'd2, 9'd20};
        17: lifting_entry = {3'd5, 9'd22};
        18: lifting_entry = {3'd1, 9'd24};
        19: lifting_entry = {3'd6, 9'd26};
        20: lifting_entry = {3'd3, 9'd28};
        21: lifting_entry = {3'd7, 9'd30};
        22: lifting_entry = {3'd0, 9'd32};
        23: lifting_entry = {3'd4, 9'd36};
        24: lifting_entry = {3'd2, 9'd40};
        25: lifting_entry = {3'd5, 9'd44};
        26: lifting_entry = {3'd1, 9'd48};
        27: lifting_entry = {3'd6, 9'd52};
        28: lifting_entry = {3'd3, 9'd56};
        29: lifting_entry = {3'd7, 9'd60};
        30: lifting_entry = {3'd0, 9'd64};
        31: lifting_entry = {3'd4, 9'd72};
        32: lifting_entry = {3'd2, 9'd80};
        33: lifting_entry = {3'd5, 9'd88};
        34: lifting_entry = {3'd1, 9'd96};
        35: lifting_entry = {3'd6, 9'd104};
        36: lifting_entry = {3'd3, 9'd112};
        37: lifting_entry = {3'd7, 9'd120};
        38: lifting_entry = {3'd0, 9'd128};
        39: lifting_entry = {3'd4, 9'd144};
        40: lifting_entry = {3'd2, 9'd160};
        41: lifting_entry = {3'd5, 9'd176};
        42: lifting_entry = {3'd1, 9'd192};
        43: lifting_entry = {3'd6, 9'd208};
        44: lifting_entry = {3'd3, 9'd224};
        45: lifting_entry = {3'd7, 9'd240};
        46: lifting_entry = {3'd0, 9'd256};
        47: lifting_entry = {3'd4, 9'd288};
        48: lifting_entry = {3'd2, 9'd320};
        49: lifting_entry = {3'd5, 9'd352};
        50: lifting_entry = {3'd1, 9'd384};
        default: lifting_entry = 12'd0;
      endcase
    end
  endfunction

  reg            found_reg;
  reg     [ 8:0] zc_reg;
  reg     [ 2:0] ils_reg;

  reg            hit;
  reg     [11:0] pick;
  reg     [11:0] entry;
  integer        index;

  // Priority compare, the smallest qualifying size wins
  always @(*) begin
    hit   = 1'b0;
    pick  = 12'd0;
    entry = 12'd0;
    for (index = SIZES - 1; index >= 0; index = index - 1) begin
      entry = lifting_entry(index);
      if ({2'b00, entry[8:0]} >= zmin) begin
        hit  = 1'b1;
        pick = entry;
      end
    end
  end

  always @(posedge clk) begin
    found_reg <= hit;
    zc_reg    <= pick[8:0];
    ils_reg   <= pick[11:9];
  end

  assign found = found_reg;
  assign zc = zc_reg;
  assign ils = ils_reg;

endmodule
