// Soft output stream
//
// Soft lines arrive from the scheduler in retire order, each with its packet
// header, and leave through a register slice with a skid entry, so m_axis_soft
// is driven from registers only. Under quiesce an open packet ends with its
// next line, which carries tlast and ABORT, and the rest of it and every packet
// not yet started are taken and dropped, so the engines' soft buffers drain.
`include "pud_defs.vh"

module pud_soft_out (
    input wire clk,
    input wire rst_n,
    input wire quiesce,

    // Soft lines in retire order
    input  wire                   s_soft_valid,
    output wire                   s_soft_ready,
    input  wire [`PUD_LINE_W-1:0] s_soft_data,
    input  wire                   s_soft_last,
    input  wire [`PUD_SHDR_W-1:0] s_soft_hdr,

    // Soft output stream
    output wire                        m_axis_soft_tvalid,
    input  wire                        m_axis_soft_tready,
    output wire [     `PUD_LINE_W-1:0] m_axis_soft_tdata,
    output wire [`PUD_SOFT_USER_W-1:0] m_axis_soft_tuser,
    output wire                        m_axis_soft_tlast,

    // Reports
    output wire                   done_valid,
    output wire [`PUD_SLOT_W-1:0] done_slot,
    output wire                   sent,

    output wire idle
);

  localparam OUT_W = `PUD_LINE_W + `PUD_SOFT_USER_W + 2 + `PUD_SLOT_W;

  // Quiesce
  reg  packet_open_reg;
  reg  drop_reg;
  wire out_ready;

  wire silent = drop_reg || (quiesce && !packet_open_reg);
  wire take = s_soft_valid && s_soft_ready;
  wire push = take && !silent;
  wire abort = quiesce && !s_soft_last;

  assign s_soft_ready = rst_n && (silent || out_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      packet_open_reg <= 1'b0;
      drop_reg <= 1'b0;
    end else if (take) begin
      if (push) packet_open_reg <= !(s_soft_last || abort);
      if (s_soft_last) drop_reg <= 1'b0;
      else if (silent || abort) drop_reg <= 1'b1;
    end
  end

  // Output slice
  wire [`PUD_SOFT_USER_W-1:0] user;
  assign user[`PUD_SOFT_USER_TAG] = s_soft_hdr[`PUD_SHDR_TAG];
  assign user[`PUD_SOFT_USER_CB] = s_soft_hdr[`PUD_SHDR_CB];
  assign user[`PUD_SOFT_USER_LAST_CB] = s_soft_hdr[`PUD_SHDR_LAST_CB];
  assign user[`PUD_SOFT_USER_ABORT] = abort;

  wire                   out_valid;
  wire                   out_job_end;
  wire [`PUD_SLOT_W-1:0] out_slot;

  pud_skid #(
      .WIDTH(OUT_W)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(push),
      .s_ready(out_ready),
      .s_data({
        s_soft_data,
        user,
        s_soft_last || abort,
        s_soft_last && s_soft_hdr[`PUD_SHDR_LAST_CB],
        s_soft_hdr[`PUD_SHDR_SLOT]
      }),
      .m_valid(out_valid),
      .m_ready(m_axis_soft_tready),
      .m_data({m_axis_soft_tdata, m_axis_soft_tuser, m_axis_soft_tlast, out_job_end, out_slot})
  );

  assign m_axis_soft_tvalid = out_valid;

  // A job's soft part is done when its last packet has left whole. A cut or
  // dropped packet reports nothing, so the job's record is forced with ABORT.
  wire out_fire = out_valid && m_axis_soft_tready;

  reg done_valid_reg;
  reg [`PUD_SLOT_W-1:0] done_slot_reg;
  reg sent_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
      sent_reg <= 1'b0;
    end else begin
      done_valid_reg <= out_fire && out_job_end;
      sent_reg <= out_fire && m_axis_soft_tlast && !m_axis_soft_tuser[`PUD_SOFT_USER_ABORT];
    end
  end

  always @(posedge clk) begin
    if (out_fire) done_slot_reg <= out_slot;
  end

  assign done_valid = done_valid_reg;
  assign done_slot = done_slot_reg;
  assign sent = sent_reg;

  assign idle = !out_valid && !packet_open_reg && !drop_reg && !done_valid_reg && !sent_reg;

endmodule
