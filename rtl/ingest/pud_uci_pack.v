// Packs the lanes of one class from lane 0, given each lane's output slot
`include "pud_defs.vh"

module pud_uci_pack #(
    parameter LLR_LANES = 16,
    parameter CNT_W = $clog2(LLR_LANES + 1)
) (
    input  wire [           LLR_LANES-1:0] lanes,
    input  wire [     LLR_LANES*CNT_W-1:0] slots,
    input  wire [           LLR_LANES-1:0] zero,
    input  wire [LLR_LANES*`PUD_LLR_W-1:0] data,
    input  wire [           LLR_LANES-1:0] scr,
    output reg  [LLR_LANES*`PUD_LLR_W-1:0] out_data,
    output reg  [           LLR_LANES-1:0] out_scr
);

  localparam W = `PUD_LLR_W;

  reg [W-1:0] value;
  integer in_lane;
  integer out_lane;
  always @* begin
    out_data = {LLR_LANES * W{1'b0}};
    out_scr  = {LLR_LANES{1'b0}};
    for (in_lane = 0; in_lane < LLR_LANES; in_lane = in_lane + 1) begin
      value = zero[in_lane] ? {W{1'b0}} : data[W*in_lane+:W];
      for (out_lane = 0; out_lane < LLR_LANES; out_lane = out_lane + 1) begin
        if (lanes[in_lane] && (slots[CNT_W*in_lane+:CNT_W] == out_lane[CNT_W-1:0])) begin
          out_data[W*out_lane+:W] = out_data[W*out_lane+:W] | value;
          out_scr[out_lane] = out_scr[out_lane] | scr[in_lane];
        end
      end
    end
  end

endmodule
