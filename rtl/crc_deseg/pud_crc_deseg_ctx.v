// CRC and desegmentation job contexts
//
// The pack and word stages hold the context of the job being output. This
// module holds the one suspended job: the pack stage's state as one vector,
// its running TB CRC, and the per-block status words of both contexts in two
// banks. An exchange strobe swaps the saved state with the current one, so a
// suspend, a restore and a swap of two open jobs are the same operation.
`include "pud_defs.vh"

module pud_crc_deseg_ctx #(
    parameter STATE_W = 233,
    parameter CRC_W   = 24
) (
    input wire clk,
    input wire rst_n,

    // Pack stage exchange
    input  wire               swap,
    input  wire               cur_open,
    input  wire [STATE_W-1:0] cur_state,
    output wire               saved_valid,
    output wire [STATE_W-1:0] saved_state,

    // Word stage exchange, in word order
    input  wire             crc_swap,
    input  wire [CRC_W-1:0] cur_crc,
    output wire [CRC_W-1:0] saved_crc,

    // Block status words, one bank per context
    input  wire                  block_write,
    input  wire                  block_write_bank,
    input  wire [  `PUD_C_W-1:0] block_write_index,
    input  wire [`PUD_DEC_W-1:0] block_write_word,
    input  wire                  block_read,
    input  wire                  block_read_bank,
    input  wire [  `PUD_C_W-1:0] block_read_index,
    output wire [`PUD_DEC_W-1:0] block_read_word
);

  localparam C_W = `PUD_C_W;
  localparam DATA_W = `PUD_DEC_W;

  // Suspended job
  // The state resets to zero because a closed context must hold an empty
  // packing accumulator when it is swapped in for a job start.
  reg               saved_valid_reg;
  reg [STATE_W-1:0] saved_state_reg;
  reg [  CRC_W-1:0] saved_crc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      saved_valid_reg <= 1'b0;
      saved_state_reg <= {STATE_W{1'b0}};
      saved_crc_reg   <= {CRC_W{1'b0}};
    end else begin
      if (swap) begin
        saved_valid_reg <= cur_open;
        saved_state_reg <= cur_state;
      end
      if (crc_swap) saved_crc_reg <= cur_crc;
    end
  end

  assign saved_valid = saved_valid_reg;
  assign saved_state = saved_state_reg;
  assign saved_crc   = saved_crc_reg;

  // Block status words
  pud_ram_1r1w #(
      .DEPTH(2 << C_W),
      .WIDTH(DATA_W)
  ) u_block_words (
      .clk    (clk),
      .wr_en  (block_write),
      .wr_addr({block_write_bank, block_write_index}),
      .wr_data(block_write_word),
      .rd_en  (block_read),
      .rd_addr({block_read_bank, block_read_index}),
      .rd_data(block_read_word)
  );

endmodule
