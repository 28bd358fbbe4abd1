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
    input wire                      s_dec_tid,
    input wire                      m_axis_tb_tvalid,
    input wire                      m_axis_tb_tready,
    input wire [               7:0] m_axis_tb_tkeep,
    input wire [`PUD_TB_USER_W-1:0] m_axis_tb_tuser,
    input wire                      m_axis_tb_tlast,
    input wire                      m_axis_tb_tid,
    input wire [              63:0] m_axis_tb_tdata,
    input wire                      tb_done_valid,
    input wire [   `PUD_TBST_W-1:0] tb_done_status,
    input wire                      quiesce,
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
    input wire       block_write,
    input wire       block_write_bank,
    input wire [1:0] block_words_owed,

    // Contexts
    input wire                   beat_valid,
    input wire                   beat_first,
    input wire                   beat_job_start,
    input wire [`PUD_C_W-1:0]    beat_cb,
    input wire                   beat_taken,
    input wire                   beat_packed,
    input wire                   current_open,
    input wire                   current_bank,
    input wire                   saved_valid,
    input wire                   saved_bank,
    input wire                   swap,
    input wire                   abort_open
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
      {s_dec_data, s_dec_last, s_dec_hdr, s_dec_tid}
  ))
  else $error("pud_crc_deseg: decoded beat withdrawn or changed");

  logic [`PUD_DHDR_W-1:0] block_hdr;
  logic                   block_tid;
  logic                   in_block;
  always @(posedge clk) begin
    if (!rst_n) begin
      in_block <= 1'b0;
    end else if (s_dec_valid && s_dec_ready) begin
      in_block  <= !s_dec_last;
      block_hdr <= s_dec_hdr;
      block_tid <= s_dec_tid;
    end
  end

  a_hdr_stable :
  assert property (s_dec_valid && in_block |-> s_dec_hdr == block_hdr && s_dec_tid == block_tid)
  else $error("pud_crc_deseg: header or TID changed inside a block");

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
  assert property (block_write |-> !block_words_owed[block_write_bank])
  else $error("pud_crc_deseg: block word written over one still to be read");

  // The two open jobs keep their block words in different banks
  a_banks_apart :
  assert property (current_open && saved_valid |-> current_bank != saved_bank)
  else $error("pud_crc_deseg: open and suspended jobs share a bank");

  // At most one job is suspended: a job never starts while one job is open
  // and another suspended, except under quiesce, which closes both
  a_one_suspended :
  assert property (beat_valid && beat_job_start && current_open && saved_valid |-> quiesce)
  else $error("pud_crc_deseg: a third job started with two open");

  // Every block packed into an open job follows that job's last block, and
  // a restored job continues at the block after the one it was suspended at
  logic [`PUD_C_W-1:0] current_last_cb;
  logic [`PUD_C_W-1:0] saved_last_cb;
  logic                restored;
  always @(posedge clk) begin
    if (!rst_n) begin
      restored <= 1'b0;
    end else if (swap) begin
      current_last_cb <= saved_last_cb;
      saved_last_cb <= current_last_cb;
      restored <= saved_valid;
    end else if (abort_open) begin
      restored <= 1'b0;
    end else if (beat_taken && beat_packed && beat_first) begin
      current_last_cb <= beat_cb;
      restored <= 1'b0;
    end
  end

  a_block_order :
  assert property (beat_taken && beat_packed && beat_first && !beat_job_start |->
                   beat_cb == current_last_cb + 1'b1)
  else $error("pud_crc_deseg: block packed out of its job's order");

  a_restore_next :
  assert property (beat_taken && beat_packed && beat_first && restored |->
                   !beat_job_start && beat_cb == current_last_cb + 1'b1)
  else $error("pud_crc_deseg: restored job does not continue at its next block");

  a_idle_closed :
  assert property (idle |-> !current_open && !saved_valid)
  else $error("pud_crc_deseg: idle with a job open or suspended");

  // Each TID's packet carries one TAG from its first beat to its last
  logic [1:0] tid_open;
  logic [`PUD_TAG_W-1:0] tid_tag[2];
  always @(posedge clk) begin
    if (!rst_n) begin
      tid_open <= 2'b00;
    end else if (m_axis_tb_tvalid && m_axis_tb_tready) begin
      tid_open[m_axis_tb_tid] <= !m_axis_tb_tlast;
      tid_tag[m_axis_tb_tid]  <= m_axis_tb_tuser[`PUD_TB_USER_TAG];
    end
  end

  a_tid_packet_whole :
  assert property (m_axis_tb_tvalid && tid_open[m_axis_tb_tid] |->
                   m_axis_tb_tuser[`PUD_TB_USER_TAG] == tid_tag[m_axis_tb_tid])
  else $error("pud_crc_deseg: packet of one TID interleaved with another job");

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
                  m_axis_tb_tkeep == 8'hFF && block_words_owed != 2'b00);

  // Context swaps: suspend, restore, two open jobs exchanged, and a
  // suspended job closed by quiesce
  c_suspend :
  cover property (swap && current_open && !saved_valid);
  c_restore :
  cover property (swap && !current_open && saved_valid && !quiesce);
  c_swap_open :
  cover property (swap && current_open && saved_valid);
  c_quiesce_suspended :
  cover property (swap && !current_open && saved_valid && quiesce);
  c_tid_interleave :
  cover property (m_axis_tb_tvalid && tid_open[!m_axis_tb_tid]);

endmodule

bind pud_crc_deseg pud_crc_deseg_chk u_crc_deseg_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_dec_valid     (s_dec_valid),
    .s_dec_ready     (s_dec_ready),
    .s_dec_data      (s_dec_data),
    .s_dec_last      (s_dec_last),
    .s_dec_hdr       (s_dec_hdr),
    .s_dec_tid       (s_dec_tid),
    .m_axis_tb_tvalid(m_axis_tb_tvalid),
    .m_axis_tb_tready(m_axis_tb_tready),
    .m_axis_tb_tkeep (m_axis_tb_tkeep),
    .m_axis_tb_tuser (m_axis_tb_tuser),
    .m_axis_tb_tlast (m_axis_tb_tlast),
    .m_axis_tb_tid   (m_axis_tb_tid),
    .m_axis_tb_tdata (m_axis_tb_tdata),
    .tb_done_valid   (tb_done_valid),
    .tb_done_status  (tb_done_status),
    .quiesce         (quiesce),
    .idle            (idle),
    .rem_bits        (u_pack.rem_bits),
    .fill            (u_pack.fill_reg),
    .fill_slices     (u_pack.fill_slice_reg),
    .acc             (u_pack.acc_reg),
    .out_ready       (out_ready),
    .push            (push_data || push_status || push_block),
    .push_kinds      ({push_data, push_status, push_block}),
    .block_write     (block_write),
    .block_write_bank(block_write_bank),
    .block_words_owed(u_pack.cbs_owed_reg),
    .beat_valid      (u_pack.in_valid_reg),
    .beat_first      (u_pack.in_first_reg),
    .beat_job_start  (u_pack.in_job_start_reg),
    .beat_cb         (u_pack.in_cb_reg),
    .beat_taken      (u_pack.in_take),
    .beat_packed     (u_pack.beat_pack),
    .current_open    (u_pack.open_reg),
    .current_bank    (u_pack.bank_reg),
    .saved_valid     (saved_valid),
    .saved_bank      (u_pack.saved_bank),
    .swap            (ctx_swap),
    .abort_open      (u_pack.abort_open)
);

bind pud_crc_deseg pud_stream_chk #(
    .WIDTH(64 + 8 + `PUD_TB_USER_W + 1 + 1),
    .NAME ("pud_crc_deseg m_axis_tb")
) u_tb_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(m_axis_tb_tvalid),
    .ready(m_axis_tb_tready),
    .data ({m_axis_tb_tdata, m_axis_tb_tkeep, m_axis_tb_tuser, m_axis_tb_tlast, m_axis_tb_tid})
);
