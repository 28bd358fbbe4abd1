// Single-port RAM wrapper
//
// One access per cycle: a write when en and wr_en, a read when en alone.
// Read data arrives one cycle later and holds until the next read. Arrays
// over 4096 bits are tiled onto 64x256 or 256x256 SRAM macros, smaller ones
// are flops.
module pud_ram_1rw #(
    parameter DEPTH = 64,
    parameter WIDTH = 32,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wr_data,
    output wire [ WIDTH-1:0] rd_data
);

  localparam USE_MACRO = (DEPTH * WIDTH > 4096);
  localparam TILE_DEPTH = (DEPTH <= 64) ? 64 : 256;
  localparam TILE_ADDR_W = (DEPTH <= 64) ? 6 : 8;
  localparam TILE_WIDTH = 256;
  localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam PAD_W = COLS * TILE_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  // Entry that a read index names when the entries are not a power of two.
  // An index past the end drops the select bits of the missing half at each
  // level of the mux tree, so every index reads a real entry and the padded
  // mux is no larger than a plain read.
  function integer fold_index;
    input integer index;
    input integer index_w;
    input integer entries;
    integer bit_pos;
    begin
      fold_index = 0;
      for (bit_pos = index_w - 1; bit_pos >= 0; bit_pos = bit_pos - 1) begin
        if (index[bit_pos] && (fold_index + (1 << bit_pos) < entries)) begin
          fold_index = fold_index + (1 << bit_pos);
        end
      end
    end
  endfunction

  generate
    if (!USE_MACRO) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;
      wire [WIDTH-1:0] read_word[0:(1<<ADDR_W)-1];

      genvar word;
      for (word = 0; word < (1 << ADDR_W); word = word + 1) begin : g_read
        assign read_word[word] = mem[fold_index(word, ADDR_W, DEPTH)];
      end

      always @(posedge clk) begin
        if (en && wr_en) mem[addr] <= wr_data;
        if (en && !wr_en) rd_data_reg <= read_word[addr];
      end

      assign rd_data = rd_data_reg;
    end else begin : g_macro
      wire [PAD_W-1:0] wr_data_pad = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
      wire [PAD_W-1:0] row_data[0:ROWS-1];
      wire [ROW_W-1:0] row;
      wire [TILE_ADDR_W-1:0] tile_addr;

      // Tile select; the row of the last read picks the output, and with one
      // row there is nothing to pick
      if (ROWS > 1) begin : g_rows
        reg [ROW_W-1:0] rd_row_reg;
        wire [PAD_W-1:0] row_word[0:(1<<ROW_W)-1];

        assign row = addr[ADDR_W-1:TILE_ADDR_W];
        assign tile_addr = addr[TILE_ADDR_W-1:0];

        always @(posedge clk) begin
          if (en && !wr_en) rd_row_reg <= row;
        end

        genvar pick;
        for (pick = 0; pick < (1 << ROW_W); pick = pick + 1) begin : g_pick
          assign row_word[pick] = row_data[fold_index(pick, ROW_W, ROWS)];
        end

        assign rd_data = row_word[rd_row_reg][WIDTH-1:0];
      end else begin : g_one_row
        assign row = {ROW_W{1'b0}};
        assign tile_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign rd_data = row_data[0][WIDTH-1:0];
      end

      genvar tile_row;
      genvar col;
      for (tile_row = 0; tile_row < ROWS; tile_row = tile_row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (TILE_DEPTH == 64) begin : g_shallow
            fakeram7_64x256 u_tile (
                .clk    (clk),
                .rd_out (row_data[tile_row][col*TILE_WIDTH+:TILE_WIDTH]),
                .we_in  (wr_en),
                .ce_in  (en && (row == tile_row)),
                .addr_in(tile_addr),
                .wd_in  (wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else begin : g_deep
            fakeram7_256x256 u_tile (
                .clk    (clk),
                .rd_out (row_data[tile_row][col*TILE_WIDTH+:TILE_WIDTH]),
                .we_in  (wr_en),
                .ce_in  (en && (row == tile_row)),
                .addr_in(tile_addr),
                .wd_in  (wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
        end
      end
    end
  endgenerate

endmodule
