// Soft copy and soft buffer of the LDPC engine
//
// When a block with SOFT stops, we copy its APP memory column by column
// through the re-read port into a soft buffer of 8-bit values, saturated to
// [-127, 127]. The copy starts before the next block's load and runs one
// column a cycle, so it stays ahead of every load write. Once the last column
// is in, the packer turns the columns into lines of the HARQ image layout.
// The buffer takes no new copy until the packer has read it all.
`include "pud_defs.vh"

module pud_ldpc_soft #(
    parameter Z_LANES = 384,
    parameter ZC_W = 9,
    parameter BANKS = (Z_LANES + 31) / 32
) (
    input wire clk,
    input wire rst_n,

    // Copy request and the block's parameters, valid with copy_start
    input  wire                   copy_start,
    input  wire                   bg,
    input  wire [       ZC_W-1:0] zc,
    input  wire [           13:0] kp,
    input  wire [           13:0] f,
    input  wire [           14:0] nf_len,
    input  wire [`PUD_SHDR_W-1:0] hdr,
    output wire                   free,
    output wire                   idle,

    // APP re-read port
    output wire                  copy_rd_valid,
    output wire [           6:0] copy_rd_col,
    input  wire [Z_LANES*10-1:0] copy_rd_data,

    // Soft lines
    output wire                   m_soft_valid,
    input  wire                   m_soft_ready,
    output wire [`PUD_LINE_W-1:0] m_soft_data,
    output wire                   m_soft_last,
    output wire [`PUD_SHDR_W-1:0] m_soft_hdr
);

  localparam APP_W = 10;
  localparam BANK_W = 256;
  localparam PAD_LANES = BANKS * 32;

  integer lane;

  // Block parameters for the packer
  reg bg_reg;
  reg [ZC_W-1:0] zc_reg;
  reg [13:0] kp_reg;
  reg [13:0] f_reg;
  reg [14:0] nf_len_reg;
  reg [`PUD_SHDR_W-1:0] hdr_reg;

  always @(posedge clk) begin
    if (copy_start) begin
      bg_reg     <= bg;
      zc_reg     <= zc;
      kp_reg     <= kp;
      f_reg      <= f;
      nf_len_reg <= nf_len;
      hdr_reg    <= hdr;
    end
  end

  // Copy sequencer
  // Column c is addressed at count c, read a cycle later and arrives a cycle
  // after that.
  reg occupied_reg;
  reg copy_run_reg;
  reg [6:0] copy_count_reg;
  reg [6:0] copy_last_reg;
  reg [1:0] arrive_valid_reg;
  reg [6:0] arrive_col_reg[0:1];
  reg wr_valid_reg;
  reg [6:0] wr_col_reg;
  reg wr_last_reg;
  reg [PAD_LANES*8-1:0] wr_data_reg;
  reg pack_start_reg;
  wire pack_done;
  wire pack_idle;

  always @(posedge clk) begin
    if (!rst_n) begin
      occupied_reg     <= 1'b0;
      copy_run_reg     <= 1'b0;
      arrive_valid_reg <= 2'b00;
      wr_valid_reg     <= 1'b0;
      pack_start_reg   <= 1'b0;
    end else begin
      if (copy_start) occupied_reg <= 1'b1;
      else if (pack_done) occupied_reg <= 1'b0;

      if (copy_start) copy_run_reg <= 1'b1;
      else if (copy_count_reg == copy_last_reg) copy_run_reg <= 1'b0;

      arrive_valid_reg <= {arrive_valid_reg[0], copy_run_reg};
      wr_valid_reg     <= arrive_valid_reg[1];
      pack_start_reg   <= wr_valid_reg && wr_last_reg;
    end
    if (copy_start) begin
      copy_count_reg <= 7'd0;
      copy_last_reg  <= (bg == `PUD_BG1) ? 7'd67 : 7'd51;
    end else begin
      copy_count_reg <= copy_count_reg + 7'd1;
    end
    arrive_col_reg[0] <= copy_count_reg;
    arrive_col_reg[1] <= arrive_col_reg[0];
    wr_col_reg        <= arrive_col_reg[1];
    wr_last_reg       <= (arrive_col_reg[1] == copy_last_reg);
  end

  assign copy_rd_valid = copy_run_reg;
  assign copy_rd_col   = copy_count_reg;

  // Saturate to [-127, 127]
  function [7:0] saturate;
    input [APP_W-1:0] value;
    begin
      if (!value[APP_W-1] && (value[APP_W-2:7] != 0)) saturate = 8'sd127;
      else if (value[APP_W-1] && ((value[APP_W-2:7] != {(APP_W - 8) {1'b1}}) || (value[6:0] == 0)))
        saturate = -8'sd127;
      else saturate = value[7:0];
    end
  endfunction

  always @(posedge clk) begin
    wr_data_reg <= {(PAD_LANES * 8) {1'b0}};
    for (lane = 0; lane < Z_LANES; lane = lane + 1) begin
      wr_data_reg[lane*8+:8] <= saturate(copy_rd_data[lane*APP_W+:APP_W]);
    end
  end

  // Soft buffer, one bank per 32 lanes of a column
  wire [BANKS*7-1:0] bank_rd_addr;
  wire [BANKS*BANK_W-1:0] bank_rd_data;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      pud_ram_1r1w #(
          .DEPTH(68),
          .WIDTH(BANK_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (wr_valid_reg),
          .wr_addr(wr_col_reg),
          .wr_data(wr_data_reg[bank*BANK_W+:BANK_W]),
          .rd_en  (1'b1),
          .rd_addr(bank_rd_addr[bank*7+:7]),
          .rd_data(bank_rd_data[bank*BANK_W+:BANK_W])
      );
    end
  endgenerate

  pud_ldpc_pack #(
      .ZC_W (ZC_W),
      .BANKS(BANKS)
  ) u_pack (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (pack_start_reg),
      .bg          (bg_reg),
      .zc          (zc_reg),
      .kp          (kp_reg),
      .f           (f_reg),
      .nf_len      (nf_len_reg),
      .hdr         (hdr_reg),
      .done        (pack_done),
      .idle        (pack_idle),
      .rd_addr     (bank_rd_addr),
      .rd_data     (bank_rd_data),
      .m_soft_valid(m_soft_valid),
      .m_soft_ready(m_soft_ready),
      .m_soft_data (m_soft_data),
      .m_soft_last (m_soft_last),
      .m_soft_hdr  (m_soft_hdr)
  );

  // Idle is registered, so that the soft path adds no logic to the engine's
  // idle output. It lags the buffer by a cycle, and when a copy starts the
  // output buffer's load and busy flag keep the engine busy over that cycle.
  reg idle_reg;

  always @(posedge clk) begin
    if (!rst_n) idle_reg <= 1'b1;
    else idle_reg <= !occupied_reg && pack_idle;
  end

  assign free = !occupied_reg;
  assign idle = idle_reg;

endmodule
