// CRC and desegmentation invariants
`include "pud_defs.vh"

module pud_crc_deseg_chk (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      s_dec_valid,
    input wire                      s_dec_ready,
    input wire [              63:0] s_dec_data,
    input wire                      s_dec_last,
    input wire [   `PUD_DHDR_W-1:0] s_dec_hdr,
    input wire                      m_axis_tb_tvalid,
    input wire                      m_axis_tb_tready,
    input wire [               7:0] m_axis_tb_tkeep,
    input wire [`PUD_TB_USER_W-1:0] m_axis_tb_tuser,
    input wire                      m_axis_tb_tlast,
    input wire [              63:0] m_axis_tb_tdata,
    input wire                      tb_done_valid,
    input wire [   `PUD_TBST_W-1:0] tb_done_status,
    input wire                      idle,

    // Pack stage
    input wire [15:0] rem_bits,
    input wire [ 6:0] fill,
    input wire [47:0] fill_slices,
    input wire [63:0] acc,
    input wire        out_ready,
    input wire        push,
    input wire [ 2:0] push_kinds,

    // Block words
    input wire block_write,
    input wire block_words_owed
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Nothing is taken or offered in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_dec_ready && !m_axis_tb_tvalid && !tb_done_valid)
  else $error("pud_crc_deseg: handshake in reset");

  // Decoded beats are held until taken, and the header holds over a block
  a_dec_held :
  assert property (s_dec_valid && !s_dec_ready |=> s_dec_valid && $stable(
      {s_dec_data, s_dec_last, s_dec_hdr}
  ))
  else $error("pud_crc_deseg: decoded beat withdrawn or changed");

  logic [`PUD_DHDR_W-1:0] block_hdr;
  logic                   in_block;
  always @(posedge clk) begin
    if (!rst_n) begin
      in_block <= 1'b0;
    end else if (s_dec_valid && s_dec_ready) begin
      in_block  <= !s_dec_last;
      block_hdr <= s_dec_hdr;
    end
  end

  a_hdr_stable :
  assert property (s_dec_valid && in_block |-> s_dec_hdr == block_hdr)
  else $error("pud_crc_deseg: header changed inside a block");

  // The last beat falls where K' ends
  a_last_at_kp :
  assert property (s_dec_valid && s_dec_ready |-> s_dec_last == (rem_bits <= 16'd64))
  else $error("pud_crc_deseg: last beat disagrees with K'");

  // Packing accumulator keeps zeros above its fill level
  a_fill_range :
  assert property (fill < 7'd64 && (acc & ~((64'd1 << fill) - 64'd1)) == 64'd0)
  else $error("pud_crc_deseg: packing accumulator out of range");

  // The kept copies of the level must track the control copy
  a_fill_copies :
  assert property (fill_slices == {8{fill[5:0]}})
  else $error("pud_crc_deseg: fill level copies differ");

  a_push_room :
  assert property (push |-> out_ready)
  else $error("pud_crc_deseg: output queue overrun");

  a_push_one :
  assert property ($onehot0(push_kinds))
  else $error("pud_crc_deseg: two pushes in one cycle");

  // A job's block words are written only after the words of the job before
  // have been read
  a_block_write_free :
  assert property (block_write |-> !block_words_owed)
  else $error("pud_crc_deseg: block word written over one still to be read");

  // Packet framing
  a_status_on_last :
  assert property (m_axis_tb_tvalid |-> m_axis_tb_tlast == m_axis_tb_tuser[`PUD_TB_USER_STATUS])
  else $error("pud_crc_deseg: status flag and tlast differ");

  a_abort_on_last :
  assert property (m_axis_tb_tvalid && m_axis_tb_tuser[`PUD_TB_USER_ABORT] |-> m_axis_tb_tlast)
  else $error("pud_crc_deseg: abort flag on a data beat");

  a_keep_contiguous :
  assert property (m_axis_tb_tvalid |-> m_axis_tb_tkeep != 8'd0 &&
                   ((m_axis_tb_tkeep + 8'd1) & m_axis_tb_tkeep) == 8'd0)
  else $error("pud_crc_deseg: tkeep not contiguous from byte 0");

  a_done_after_status :
  assert property (tb_done_valid |-> $past(
      m_axis_tb_tvalid && m_axis_tb_tready && m_axis_tb_tlast
  ) && tb_done_status == $past(
      m_axis_tb_tdata
  ))
  else $error("pud_crc_deseg: completion without its status beat");

  a_idle_empty :
  assert property (idle |-> !m_axis_tb_tvalid)
  else $error("pud_crc_deseg: idle with output waiting");

  // A quiesce forces the records of every job once all units are idle, so a
  // completion report must never leave while idle is asserted
  a_idle_no_report :
  assert property (idle |-> !tb_done_valid)
  else $error("pud_crc_deseg: completion report while idle");

  c_abort :
  cover property (m_axis_tb_tvalid && m_axis_tb_tuser[`PUD_TB_USER_ABORT]);
  c_partial_keep :
  cover property (m_axis_tb_tvalid && m_axis_tb_tkeep != 8'hFF);
  c_out_stall :
  cover property (m_axis_tb_tvalid && !m_axis_tb_tready);
  c_in_stall :
  cover property (s_dec_valid && !s_dec_ready);
  c_block_word_stall :
  cover property (m_axis_tb_tvalid && !m_axis_tb_tready && !m_axis_tb_tlast &&
                  m_axis_tb_tkeep == 8'hFF && block_words_owed);

endmodule

bind pud_crc_deseg pud_crc_deseg_chk u_crc_deseg_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_dec_valid     (s_dec_valid),
    .s_dec_ready     (s_dec_ready),
    .s_dec_data      (s_dec_data),
    .s_dec_last      (s_dec_last),
    .s_dec_hdr       (s_dec_hdr),
    .m_axis_tb_tvalid(m_axis_tb_tvalid),
    .m_axis_tb_tready(m_axis_tb_tready),
    .m_axis_tb_tkeep (m_axis_tb_tkeep),
    .m_axis_tb_tuser (m_axis_tb_tuser),
    .m_axis_tb_tlast (m_axis_tb_tlast),
    .m_axis_tb_tdata (m_axis_tb_tdata),
    .tb_done_valid   (tb_done_valid),
    .tb_done_status  (tb_done_status),
    .idle            (idle),
    .rem_bits        (u_pack.rem_bits),
    .fill            (u_pack.fill_reg),
    .fill_slices     (u_pack.fill_slice_reg),
    .acc             (u_pack.acc_reg),
    .out_ready       (out_ready),
    .push            (push_data || push_status || push_block),
    .push_kinds      ({push_data, push_status, push_block}),
    .block_write     (block_write),
    .block_words_owed(u_pack.cbs_owed_reg)
);

bind pud_crc_deseg pud_stream_chk #(
    .WIDTH(64 + 8 + `PUD_TB_USER_W + 1),
    .NAME ("pud_crc_deseg m_axis_tb")
) u_tb_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(m_axis_tb_tvalid),
    .ready(m_axis_tb_tready),
    .data ({m_axis_tb_tdata, m_axis_tb_tkeep, m_axis_tb_tuser, m_axis_tb_tlast})
);
