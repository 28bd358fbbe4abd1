// Equivalence of the HARQ combine and a mutant of it, from reset
//
// Both copies take the same free inputs and every output must agree in every
// cycle. Every block streams, so the park and resume inputs are tied off. A block's format, length and COMBINE flag hold from its first line to
// its last, as the block table gives them.
`include "pud_defs.vh"

module harq_cmb_equiv (
    input wire        clk,
    input wire        cmb_valid,
    input wire [11:0] cmb_addr,
    input wire [ 2:0] cmb_nlines,
    input wire        cmb_combine,
    input wire        cmb_harq4,
    input wire        s_cbl_valid,
    input wire [15:0] s_cbl_data,
    input wire        s_cbl_touched,
    input wire        s_cbl_last,
    input wire        line_ready,
    input wire        line_slot_busy,
    input wire        line_error,
    input wire [15:0] line_data,
    input wire        m_ld_ready,
    input wire        wl_free,
    input wire        cmd_free,
    input wire        quiesce
);

  localparam OUT_W = 64;

  // Reset in the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  wire [OUT_W-1:0] gold_out;
  wire [OUT_W-1:0] mutant_out;

  // Block fields hold while a block is part way through
  wire gold_fire;
  wire gold_advance;
  reg mid_block_reg;
  reg [2:0] nlines_reg;
  reg combine_reg;
  reg harq4_reg;
  reg [11:0] addr_reg;

  always @(posedge clk) begin
    if (!rst_n) mid_block_reg <= 1'b0;
    else if (gold_fire) mid_block_reg <= !gold_advance;
    nlines_reg  <= cmb_nlines;
    combine_reg <= cmb_combine;
    harq4_reg   <= cmb_harq4;
    addr_reg    <= cmb_addr;
  end

  always @(*) begin
    if (mid_block_reg) begin
      assume (cmb_valid);
      assume (cmb_nlines == nlines_reg);
      assume (cmb_combine == combine_reg);
      assume (cmb_harq4 == harq4_reg);
      assume (cmb_addr == addr_reg);
    end
    assume (cmb_nlines != 3'd0);
  end

  harq_cmb_side #(
      .MUTANT(0)
  ) u_gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .quiesce       (quiesce),
      .cmb_valid     (cmb_valid),
      .cmb_addr      (cmb_addr),
      .cmb_nlines    (cmb_nlines),
      .cmb_combine   (cmb_combine),
      .cmb_harq4     (cmb_harq4),
      .s_cbl_valid   (s_cbl_valid),
      .s_cbl_data    (s_cbl_data),
      .s_cbl_touched (s_cbl_touched),
      .s_cbl_last    (s_cbl_last),
      .line_ready    (line_ready),
      .line_slot_busy(line_slot_busy),
      .line_error    (line_error),
      .line_data     (line_data),
      .m_ld_ready    (m_ld_ready),
      .wl_free       (wl_free),
      .cmd_free      (cmd_free),
      .fire          (gold_fire),
      .advance       (gold_advance),
      .outputs       (gold_out)
  );

  harq_cmb_side #(
      .MUTANT(1)
  ) u_mutant (
      .clk           (clk),
      .rst_n         (rst_n),
      .quiesce       (quiesce),
      .cmb_valid     (cmb_valid),
      .cmb_addr      (cmb_addr),
      .cmb_nlines    (cmb_nlines),
      .cmb_combine   (cmb_combine),
      .cmb_harq4     (cmb_harq4),
      .s_cbl_valid   (s_cbl_valid),
      .s_cbl_data    (s_cbl_data),
      .s_cbl_touched (s_cbl_touched),
      .s_cbl_last    (s_cbl_last),
      .line_ready    (line_ready),
      .line_slot_busy(line_slot_busy),
      .line_error    (line_error),
      .line_data     (line_data),
      .m_ld_ready    (m_ld_ready),
      .wl_free       (wl_free),
      .cmd_free      (cmd_free),
      .fire          (),
      .advance       (),
      .outputs       (mutant_out)
  );

  always @(posedge clk) begin
    if (rst_n) assert (gold_out == mutant_out);
  end

endmodule

// One copy of the combine at two values a line, with its outputs gathered
module harq_cmb_side #(
    parameter MUTANT = 0
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        quiesce,
    input  wire        cmb_valid,
    input  wire [11:0] cmb_addr,
    input  wire [ 2:0] cmb_nlines,
    input  wire        cmb_combine,
    input  wire        cmb_harq4,
    input  wire        s_cbl_valid,
    input  wire [15:0] s_cbl_data,
    input  wire        s_cbl_touched,
    input  wire        s_cbl_last,
    input  wire        line_ready,
    input  wire        line_slot_busy,
    input  wire        line_error,
    input  wire [15:0] line_data,
    input  wire        m_ld_ready,
    input  wire        wl_free,
    input  wire        cmd_free,
    output wire        fire,
    output wire        advance,
    output wire [63:0] outputs
);

  wire s_cbl_ready;
  wire cmb_advance;
  wire [0:0] line_id;
  wire [0:0] line_beat;
  wire [0:0] ram_id;
  wire [0:0] ram_beat;
  wire line_read;
  wire free;
  wire m_ld_valid;
  wire [15:0] m_ld_data;
  wire m_ld_last;
  wire wl_push;
  wire [15:0] wl_data;
  wire [1:0] wl_strobe;
  wire cmd_push;
  wire [11:0] cmd_addr;
  wire [1:0] cmd_beats;
  wire cmd_drop;
  wire cmd_block_last;
  wire cmd_error;
  wire busy;

  generate
    if (MUTANT == 0) begin : g_gold
      pud_harq_cmb #(
          .ADDR_W      (12),
          .NLINES_W    (3),
          .ID_W        (1),
          .BURST_W     (1),
          .LINE_LLRS   (2),
          .LINE_BYTES_W(1),
          .LD_DEPTH    (2),
          .WQ_DEPTH    (3),
          .CMD_DEPTH   (2),
          .CP_DEPTH    (4)
      ) u_cmb (
          .clk           (clk),
          .rst_n         (rst_n),
          .quiesce       (quiesce),
          .cmb_valid     (cmb_valid),
          .cmb_addr      (cmb_addr),
          .cmb_nlines    (cmb_nlines),
          .cmb_combine   (cmb_combine),
          .cmb_harq4     (cmb_harq4),
          .cmb_advance   (cmb_advance),
          .s_cbl_valid   (s_cbl_valid),
          .s_cbl_ready   (s_cbl_ready),
          .s_cbl_data    (s_cbl_data),
          .s_cbl_touched (s_cbl_touched),
          .s_cbl_last    (s_cbl_last),
          .line_id       (line_id),
          .line_beat     (line_beat),
          .ram_id        (ram_id),
          .ram_beat      (ram_beat),
          .line_ready    (line_ready),
          .line_slot_busy(line_slot_busy),
          .line_error    (line_error),
          .line_read     (line_read),
          .line_data     (line_data),
          .free          (free),
          .m_ld_valid    (m_ld_valid),
          .m_ld_ready    (m_ld_ready),
          .m_ld_data     (m_ld_data),
          .m_ld_last     (m_ld_last),
          .wl_push       (wl_push),
          .wl_data       (wl_data),
          .wl_strobe     (wl_strobe),
          .wl_free       (wl_free),
          .cmd_push      (cmd_push),
          .cmd_addr      (cmd_addr),
          .cmd_beats     (cmd_beats),
          .cmd_drop      (cmd_drop),
          .cmd_block_last(cmd_block_last),
          .cmd_error     (cmd_error),
          .cmd_free      (cmd_free),
          .cmb_slot      (4'd0),
          .pbit_valid    (1'b1),
          .pbit_park     (1'b0),
          .pbit_pop      (),
          .lord_valid    (1'b1),
          .lord_resume   (1'b0),
          .lord_pop      (),
          .start         (),
          .start_park    (),
          .park_copy_start(),
          .ring_full     (1'b0),
          .ring_addr     (12'd0),
          .pin_valid     (),
          .pin_slot      (),
          .pin_addr      (),
          .pin_nlines    (),
          .pin_query_addr(),
          .pin_query_slot(),
          .pin_mask      (16'd0),
          .id_restart    (1'b0),
          .id_wrap       (1'b0),
          .res_step      (1'b0),
          .res_read      (1'b0),
          .res_last      (1'b0),
          .ld_room       (),
          .cmd_copy      (),
          .cmd_pins      (),
          .cp_push       (),
          .cp_data       (),
          .cp_free       (1'b0),
          .busy          (busy)
      );
    end else begin : g_mutant
      pud_harq_cmb_mutant #(
          .ADDR_W      (12),
          .NLINES_W    (3),
          .ID_W        (1),
          .BURST_W     (1),
          .LINE_LLRS   (2),
          .LINE_BYTES_W(1),
          .LD_DEPTH    (2),
          .WQ_DEPTH    (3),
          .CMD_DEPTH   (2),
          .CP_DEPTH    (4)
      ) u_cmb (
          .clk           (clk),
          .rst_n         (rst_n),
          .quiesce       (quiesce),
          .cmb_valid     (cmb_valid),
          .cmb_addr      (cmb_addr),
          .cmb_nlines    (cmb_nlines),
          .cmb_combine   (cmb_combine),
          .cmb_harq4     (cmb_harq4),
          .cmb_advance   (cmb_advance),
          .s_cbl_valid   (s_cbl_valid),
          .s_cbl_ready   (s_cbl_ready),
          .s_cbl_data    (s_cbl_data),
          .s_cbl_touched (s_cbl_touched),
          .s_cbl_last    (s_cbl_last),
          .line_id       (line_id),
          .line_beat     (line_beat),
          .ram_id        (ram_id),
          .ram_beat      (ram_beat),
          .line_ready    (line_ready),
          .line_slot_busy(line_slot_busy),
          .line_error    (line_error),
          .line_read     (line_read),
          .line_data     (line_data),
          .free          (free),
          .m_ld_valid    (m_ld_valid),
          .m_ld_ready    (m_ld_ready),
          .m_ld_data     (m_ld_data),
          .m_ld_last     (m_ld_last),
          .wl_push       (wl_push),
          .wl_data       (wl_data),
          .wl_strobe     (wl_strobe),
          .wl_free       (wl_free),
          .cmd_push      (cmd_push),
          .cmd_addr      (cmd_addr),
          .cmd_beats     (cmd_beats),
          .cmd_drop      (cmd_drop),
          .cmd_block_last(cmd_block_last),
          .cmd_error     (cmd_error),
          .cmd_free      (cmd_free),
          .cmb_slot      (4'd0),
          .pbit_valid    (1'b1),
          .pbit_park     (1'b0),
          .pbit_pop      (),
          .lord_valid    (1'b1),
          .lord_resume   (1'b0),
          .lord_pop      (),
          .start         (),
          .start_park    (),
          .park_copy_start(),
          .ring_full     (1'b0),
          .ring_addr     (12'd0),
          .pin_valid     (),
          .pin_slot      (),
          .pin_addr      (),
          .pin_nlines    (),
          .pin_query_addr(),
          .pin_query_slot(),
          .pin_mask      (16'd0),
          .id_restart    (1'b0),
          .id_wrap       (1'b0),
          .res_step      (1'b0),
          .res_read      (1'b0),
          .res_last      (1'b0),
          .ld_room       (),
          .cmd_copy      (),
          .cmd_pins      (),
          .cp_push       (),
          .cp_data       (),
          .cp_free       (1'b0),
          .busy          (busy)
      );
    end
  endgenerate

  assign fire = s_cbl_ready;
  assign advance = cmb_advance;

  // The write data and strobes count only with a push, as the write issue reads them
  assign outputs = {
    s_cbl_ready,
    cmb_advance,
    line_id,
    line_beat,
    ram_id,
    ram_beat,
    line_read,
    free,
    m_ld_valid,
    m_ld_valid ? m_ld_data : 16'd0,
    m_ld_valid && m_ld_last,
    wl_push,
    wl_push ? wl_data : 16'd0,
    wl_push ? wl_strobe : 2'd0,
    cmd_push,
    cmd_push ? {cmd_addr, cmd_beats, cmd_drop, cmd_block_last, cmd_error} : 17'd0,
    busy
  };

endmodule
