// Register copies kept for timing in the HARQ manager
//
// Each copy must equal the value it stands for whenever that value is used,
// so a copy that drifts shows here before it shows at a port.
module pud_harq_copy_chk #(
    parameter WIDTH = 1,
    parameter NAME  = "copy"
) (
    input wire             clk,
    input wire             rst_n,
    input wire             check,
    input wire [WIDTH-1:0] original,
    input wire [WIDTH-1:0] copy
);

  a_copy_equal :
  assert property (@(posedge clk) disable iff (!rst_n) check |-> copy == original)
  else $error("harq %s: copy %h, original %h", NAME, $sampled(copy), $sampled(original));

endmodule

// Combine pointer fields against the table entry
bind pud_harq_hazard pud_harq_copy_chk #(
    .WIDTH(ADDR_W + NLINES_W + 2),
    .NAME ("combine pointer fields")
) u_cmb_fields_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .check   (cmb_valid),
    .original({addr_reg[cmb_index], nlines_reg[cmb_index], combine_reg[cmb_index], harq4_reg[cmb_index]}),
    .copy    ({cmb_addr_reg, cmb_nlines_reg, cmb_combine_reg, cmb_harq4_reg})
);

// Prefetch pointer address against the table entry
bind pud_harq_hazard pud_harq_copy_chk #(
    .WIDTH(ADDR_W),
    .NAME ("prefetch pointer address")
) u_rd_addr_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .check   (rd_valid),
    .original(addr_reg[rd_index]),
    .copy    (rd_addr_reg)
);

// Reorder buffer read address against the combine position
bind pud_harq_cmb pud_harq_copy_chk #(
    .WIDTH(ID_W + BURST_W + 1),
    .NAME ("reorder buffer read address")
) u_ram_addr_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .check   (1'b1),
    .original({id_reg, line_reg[BURST_W:0]}),
    .copy    ({ram_id_reg, ram_line_reg})
);

// Write issue's line data pick against its copy flag
bind pud_harq_wr pud_harq_copy_chk #(
    .WIDTH(1),
    .NAME ("write line pick")
) u_wcopy_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .check   (1'b1),
    .original(wcopy_reg[0]),
    .copy    (wcopy_data_reg)
);

// Reorder buffer row copies, one per slice of the line
module pud_harq_row_chk #(
    parameter SLICES = 8,
    parameter ROW_W  = 2
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    read_en,
    input wire [SLICES*ROW_W-1:0] rows
);

  // The copies only load on a read, so checking them as its data comes out
  // covers every value they hold while the line is in use
  a_rows_equal :
  assert property (@(posedge clk) disable iff (!rst_n) $past(read_en) |-> rows == {SLICES{rows[ROW_W-1:0]}})
  else $error("harq reorder buffer row copies differ: %h", $sampled(rows));

endmodule

bind pud_harq_rob pud_harq_row_chk #(
    .SLICES(8),
    .ROW_W ($clog2((ID_COUNT << BURST_W) / 128))
) u_row_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .read_en(read_en),
    .rows({
      g_split.g_slice[7].row_reg,
      g_split.g_slice[6].row_reg,
      g_split.g_slice[5].row_reg,
      g_split.g_slice[4].row_reg,
      g_split.g_slice[3].row_reg,
      g_split.g_slice[2].row_reg,
      g_split.g_slice[1].row_reg,
      g_split.g_slice[0].row_reg
    })
);
