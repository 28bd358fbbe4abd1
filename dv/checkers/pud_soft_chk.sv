// Soft stream: handshake, packet order against the soft order queue, ABORT and header rules
`include "pud_defs.vh"

module pud_soft_order_chk (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   quiesce,
    input wire                   dispatch,
    input wire [`PUD_ECMD_W-1:0] m_cmd_data,
    input wire                   soft_valid,
    input wire                   soft_ready,
    input wire                   soft_last,
    input wire [`PUD_SHDR_W-1:0] soft_hdr
);

  // SLOT and CB of every block dispatched with SOFT, in dispatch order
  logic [11:0] order_id[$];
  logic [11:0] head_id;
  logic head_known;

  wire soft_dispatch = dispatch && m_cmd_data[`PUD_ECMD_SOFT];
  wire packet_end = soft_valid && soft_ready && soft_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      order_id.delete();
    end else begin
      if (packet_end && order_id.size() > 0) void'(order_id.pop_front());
      if (soft_dispatch) order_id.push_back({m_cmd_data[`PUD_ECMD_CB], m_cmd_data[`PUD_ECMD_SLOT]});
    end
    head_known = order_id.size() > 0;
    head_id = head_known ? order_id[0] : 12'd0;
  end

  a_soft_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      soft_valid |-> head_known && {soft_hdr[`PUD_SHDR_CB], soft_hdr[`PUD_SHDR_SLOT]} == head_id)
  else
    $error("cb_sched: soft packet of block %h out of order, expected %h",
           {soft_hdr[`PUD_SHDR_CB], soft_hdr[`PUD_SHDR_SLOT]}, head_id);

  c_soft_two_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) order_id.size() >= 2 && soft_valid && !soft_ready);

endmodule

module pud_soft_out_chk (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        quiesce,
    input wire                        s_soft_ready,
    input wire                        m_axis_soft_tvalid,
    input wire                        m_axis_soft_tready,
    input wire [     `PUD_LINE_W-1:0] m_axis_soft_tdata,
    input wire [`PUD_SOFT_USER_W-1:0] m_axis_soft_tuser,
    input wire                        m_axis_soft_tlast
);

  localparam HEAD_W = `PUD_SOFT_USER_W - 1;

  pud_stream_chk #(
      .WIDTH(`PUD_LINE_W + `PUD_SOFT_USER_W + 1),
      .NAME ("m_axis_soft")
  ) u_stream (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axis_soft_tvalid),
      .ready(m_axis_soft_tready),
      .data ({m_axis_soft_tlast, m_axis_soft_tuser, m_axis_soft_tdata})
  );

  wire abort = m_axis_soft_tuser[`PUD_SOFT_USER_ABORT];
  wire fire = m_axis_soft_tvalid && m_axis_soft_tready;

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_soft_ready)
  else $error("pud_soft_out: soft lines taken during reset");

  a_abort_closes :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_soft_tvalid && abort |-> m_axis_soft_tlast)
  else $error("pud_soft_out: ABORT on a beat that does not close its packet");

  a_abort_in_quiesce :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_soft_tvalid && abort |-> quiesce)
  else $error("pud_soft_out: ABORT without a quiesce");

  // TAG, CB and LAST_CB stay the same over a packet
  logic open_reg;
  logic [HEAD_W-1:0] head_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
    end else if (fire) begin
      open_reg <= !m_axis_soft_tlast;
      if (!open_reg) head_reg <= m_axis_soft_tuser[HEAD_W-1:0];
    end
  end

  a_header_constant :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_soft_tvalid && open_reg |-> m_axis_soft_tuser[HEAD_W-1:0] == head_reg)
  else $error("pud_soft_out: tuser changed inside a packet");

  c_abort :
  cover property (@(posedge clk) disable iff (!rst_n) fire && abort);

  c_packet_held :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_soft_tvalid && !m_axis_soft_tready && open_reg);

endmodule

bind pud_cb_sched pud_soft_order_chk u_soft_order_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .quiesce     (quiesce),
    .dispatch    (dispatch),
    .m_cmd_data  (m_cmd_data),
    .soft_valid  (soft_head_valid),
    .soft_ready  (soft_out_ready),
    .soft_last   (soft_head_last),
    .soft_hdr    (soft_head_hdr)
);

bind pud_soft_out pud_soft_out_chk u_soft_out_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .quiesce           (quiesce),
    .s_soft_ready      (s_soft_ready),
    .m_axis_soft_tvalid(m_axis_soft_tvalid),
    .m_axis_soft_tready(m_axis_soft_tready),
    .m_axis_soft_tdata (m_axis_soft_tdata),
    .m_axis_soft_tuser (m_axis_soft_tuser),
    .m_axis_soft_tlast (m_axis_soft_tlast)
);
