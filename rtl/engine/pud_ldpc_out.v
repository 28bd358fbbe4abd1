// Output buffer of one decoded block and its packer onto 64-bit beats
//
// Columns are appended to a bit queue at its fill level, Zc bits each, and
// beats leave from the bottom of the queue. Appending stops once K' bits are
// in, and the hard decisions are already 0 from bit K' on.
`include "pud_defs.vh"

module pud_ldpc_out #(
    parameter Z_LANES = 384,
    parameter ZC_W = 9
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   load,
    input  wire [ 22*Z_LANES-1:0] load_bits,
    input  wire [       ZC_W-1:0] load_zc,
    input  wire [           13:0] load_kp,
    input  wire [`PUD_DHDR_W-1:0] load_hdr,
    output wire                   busy,
    output wire                   m_dec_valid,
    input  wire                   m_dec_ready,
    output wire [ `PUD_DEC_W-1:0] m_dec_data,
    output wire                   m_dec_last,
    output wire [`PUD_DHDR_W-1:0] m_dec_hdr
);

  localparam QUEUE_W = Z_LANES + 64;

  reg [22*Z_LANES-1:0] bits_reg;
  reg [ZC_W-1:0] zc_reg;
  reg [13:0] kp_reg;
  reg [`PUD_DHDR_W-1:0] hdr_reg;
  reg busy_reg;
  reg [4:0] col_reg;
  reg [14:0] appended_reg;
  reg [14:0] sent_reg;
  reg [QUEUE_W-1:0] queue_reg;
  reg [ZC_W:0] level_reg;

  wire all_in = (appended_reg >= {1'b0, kp_reg});
  wire beat_valid = busy_reg && ((level_reg >= 64) || (all_in && level_reg != 0));
  wire beat_last = (sent_reg + 15'd64 >= {1'b0, kp_reg});
  wire beat_take = beat_valid && m_dec_ready;
  wire append = busy_reg && !all_in && (level_reg < 64);

  // Padded to the 32 columns that col_reg can name
  wire [32*Z_LANES-1:0] bits_padded = {{(10 * Z_LANES) {1'b0}}, bits_reg};
  wire [Z_LANES-1:0] column = bits_padded[col_reg*Z_LANES+:Z_LANES];
  wire [QUEUE_W-1:0] column_wide = {{64{1'b0}}, column} << level_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
    end else if (load) begin
      busy_reg     <= 1'b1;
      col_reg      <= 5'd0;
      appended_reg <= 15'd0;
      sent_reg     <= 15'd0;
      queue_reg    <= {QUEUE_W{1'b0}};
      level_reg    <= {(ZC_W + 1) {1'b0}};
    end else if (busy_reg) begin
      if (append) begin
        queue_reg    <= queue_reg | column_wide;
        level_reg    <= level_reg + zc_reg;
        col_reg      <= col_reg + 5'd1;
        appended_reg <= appended_reg + {{(15 - ZC_W) {1'b0}}, zc_reg};
      end else if (beat_take) begin
        queue_reg <= queue_reg >> 64;
        level_reg <= (level_reg > 64) ? level_reg - 10'd64 : {(ZC_W + 1) {1'b0}};
        sent_reg  <= sent_reg + 15'd64;
        if (beat_last) busy_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      bits_reg <= load_bits;
      zc_reg   <= load_zc;
      kp_reg   <= load_kp;
      hdr_reg  <= load_hdr;
    end
  end

  assign busy = busy_reg;
  assign m_dec_valid = rst_n && beat_valid;
  assign m_dec_data = queue_reg[63:0];
  assign m_dec_last = beat_last;
  assign m_dec_hdr = hdr_reg;

endmodule
