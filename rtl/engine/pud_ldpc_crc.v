// Column-serial CRC check of a hard-decision snapshot
//
// Each column folds in as S = S x^Zc + F(column) mod g, where F weighs lane l
// with x^(Z_LANES-1-l). The result is x^(Z_LANES-Zc) times the remainder of
// the whole message, which is 0 exactly when the CRC passes. The products
// a x^b mod g of a = x^Zc mod g are tabled at block start, one per cycle.
module pud_ldpc_crc #(
    parameter Z_LANES = 384
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               init,
    input  wire [        1:0] crc_sel,
    input  wire [        8:0] zc,
    input  wire               start,
    input  wire               col_valid,
    input  wire [Z_LANES-1:0] col_data,
    output wire               pass
);

  localparam [23:0] POLY_24B = 24'h800063;
  localparam [23:0] POLY_24A = 24'h864CFB;
  localparam [23:0] POLY_16 = 24'h001021;

  reg [1:0] sel_reg;

  function [23:0] times_x;
    input [23:0] value;
    input [1:0] sel;
    begin
      if (sel == 2'd2) times_x = {8'd0, value[14:0], 1'b0} ^ (value[15] ? POLY_16 : 24'd0);
      else if (sel == 2'd1) times_x = {value[22:0], 1'b0} ^ (value[23] ? POLY_24A : 24'd0);
      else times_x = {value[22:0], 1'b0} ^ (value[23] ? POLY_24B : 24'd0);
    end
  endfunction

  // Step table
  wire [23:0] step;
  pud_crc_rom u_rom (
      .crc_sel(crc_sel),
      .zc     (zc),
      .step   (step)
  );

  reg [23:0] table_reg[0:23];
  reg [4:0] fill_reg;
  integer b;
  integer entry;

  // Each entry is written from its neighbour by a constant index, so the fill
  // never reads past the table.
  always @(posedge clk) begin
    if (!rst_n) begin
      fill_reg <= 5'd24;
    end else if (init) begin
      table_reg[0] <= step;
      sel_reg <= crc_sel;
      fill_reg <= 5'd1;
    end else if (fill_reg != 5'd24) begin
      for (entry = 1; entry < 24; entry = entry + 1) begin
        if (fill_reg == entry[4:0]) table_reg[entry] <= times_x(table_reg[entry-1], sel_reg);
      end
      fill_reg <= fill_reg + 5'd1;
    end
  end

  // Column fold, one parity tree per polynomial and remainder bit
  function [Z_LANES-1:0] fold_mask;
    input [1:0] sel;
    // verilator lint_off UNUSEDSIGNAL
    input integer bit_index;
    // verilator lint_on UNUSEDSIGNAL
    reg [23:0] power;
    integer l;
    begin
      power = 24'd1;
      for (l = Z_LANES - 1; l >= 0; l = l - 1) begin
        fold_mask[l] = power[bit_index];
        power = times_x(power, sel);
      end
    end
  endfunction

  wire [23:0] fold_24b;
  wire [23:0] fold_24a;
  wire [23:0] fold_16;

  genvar g;
  generate
    for (g = 0; g < 24; g = g + 1) begin : g_fold
      localparam [Z_LANES-1:0] MASK_24B = fold_mask(2'd0, g);
      localparam [Z_LANES-1:0] MASK_24A = fold_mask(2'd1, g);
      localparam [Z_LANES-1:0] MASK_16 = fold_mask(2'd2, g);
      assign fold_24b[g] = ^(col_data & MASK_24B);
      assign fold_24a[g] = ^(col_data & MASK_24A);
      assign fold_16[g]  = (g < 16) ? ^(col_data & MASK_16) : 1'b0;
    end
  endgenerate

  wire [23:0] fold = (sel_reg == 2'd2) ? fold_16 : ((sel_reg == 2'd1) ? fold_24a : fold_24b);

  reg [23:0] fold_reg;
  reg fold_valid_reg;
  reg [23:0] state_reg;
  reg [23:0] product;

  always @* begin
    product = 24'd0;
    for (b = 0; b < 24; b = b + 1) begin
      if (state_reg[b]) product = product ^ table_reg[b];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fold_valid_reg <= 1'b0;
      state_reg <= 24'd0;
    end else begin
      fold_valid_reg <= col_valid;
      if (start) state_reg <= 24'd0;
      else if (fold_valid_reg) state_reg <= product ^ fold_reg;
    end
    fold_reg <= fold;
  end

  assign pass = (state_reg == 24'd0);

endmodule
