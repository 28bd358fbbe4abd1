// Soft path checks: the soft stream, the copy ahead of every APP write, and the soft buffer's occupancy
`include "pud_defs.vh"

module pud_engine_soft_chk (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   m_soft_valid,
    input wire                   m_soft_ready,
    input wire [`PUD_LINE_W-1:0] m_soft_data,
    input wire                   m_soft_last,
    input wire [`PUD_SHDR_W-1:0] m_soft_hdr,
    // Stop of a block with SOFT, and every APP write
    input wire                   soft_stop,
    input wire                   bg,
    input wire                   app_wr_en,
    input wire [            6:0] app_wr_addr,
    // Copy reads as the APP memory samples them
    input wire                   copy_rd_valid,
    input wire [            6:0] copy_rd_col,
    input wire [            6:0] reread_addr,
    // Soft buffer
    input wire                   copy_start,
    input wire                   occupied,
    input wire                   buffer_wr_en,
    input wire                   pack_start,
    input wire                   pack_active,
    input wire [           14:0] nf_len,
    input wire                   fifo_push,
    input wire                   fifo_ready
);

  // Handshake, with the header and last flag held as well
  pud_stream_chk #(
      .WIDTH(`PUD_LINE_W + 1 + `PUD_SHDR_W),
      .NAME ("engine soft")
  ) u_soft_stream_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_soft_valid),
      .ready(m_soft_ready),
      .data ({m_soft_hdr, m_soft_last, m_soft_data})
  );

  // Header constant over a packet
  reg packet_open;
  reg [`PUD_SHDR_W-1:0] packet_hdr;

  always @(posedge clk) begin
    if (!rst_n) begin
      packet_open <= 1'b0;
    end else if (m_soft_valid && m_soft_ready) begin
      packet_open <= !m_soft_last;
      packet_hdr  <= m_soft_hdr;
    end
  end

  a_header_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_soft_valid && packet_open |-> m_soft_hdr === packet_hdr)
  else $error("engine soft: header %h changed within the packet from %h", $sampled(m_soft_hdr),
              $sampled(packet_hdr));

  // Columns of a stopped SOFT block that the copy has not yet read. No APP
  // write may reach such a column, neither a late decode write nor the next
  // load.
  reg [67:0] uncopied;
  reg copy_sampled;
  reg [6:0] copy_sampled_col;
  integer column;

  always @(posedge clk) begin
    if (!rst_n) begin
      uncopied     <= 68'd0;
      copy_sampled <= 1'b0;
    end else begin
      copy_sampled     <= copy_rd_valid;
      copy_sampled_col <= copy_rd_col;
      if (soft_stop) begin
        for (column = 0; column < 68; column = column + 1) uncopied[column] <= (column < (bg ? 52 : 68));
      end else if (copy_sampled) begin
        uncopied[copy_sampled_col] <= 1'b0;
      end
    end
  end

  a_copy_before_write :
  assert property (@(posedge clk) disable iff (!rst_n) app_wr_en |-> !uncopied[app_wr_addr])
  else $error("engine soft: APP column %0d written before the soft copy read it", $sampled(app_wr_addr));

  a_copy_address :
  assert property (@(posedge clk) disable iff (!rst_n) copy_sampled |-> reread_addr === copy_sampled_col)
  else $error("engine soft: copy address %0d not on the re-read port (%0d)", $sampled(copy_sampled_col),
              $sampled(reread_addr));

  a_copy_complete :
  assert property (@(posedge clk) disable iff (!rst_n) pack_start |-> uncopied == 68'd0)
  else $error("engine soft: packing starts before the copy has read every column");

  // Occupancy: one block in the buffer, no write while the packer reads it
  a_copy_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) copy_start |-> !occupied)
  else $error("engine soft: copy started into an occupied soft buffer");

  a_no_write_while_packing :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_wr_en |-> !pack_active && occupied)
  else $error("engine soft: soft buffer written while the packer reads it or while it is free");

  a_pack_occupied :
  assert property (@(posedge clk) disable iff (!rst_n) pack_active |-> occupied)
  else $error("engine soft: packer reads a soft buffer that holds no block");

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_ready)
  else $error("engine soft: line pushed into a full output FIFO");

  // Lines per packet
  int expect_lines[$];
  int lines_seen = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      expect_lines.delete();
      lines_seen = 0;
    end else begin
      if (pack_start) expect_lines.push_back((nf_len + 31) / 32);
      if (m_soft_valid && m_soft_ready) begin
        lines_seen++;
        if (m_soft_last) begin
          if (expect_lines.size() == 0) begin
            $error("engine soft: packet without a packed block");
          end else begin
            if (lines_seen != expect_lines[0])
              $error("engine soft: packet of %0d lines, expected %0d", lines_seen, expect_lines[0]);
            void'(expect_lines.pop_front());
          end
          lines_seen = 0;
        end
      end
    end
  end

  c_soft_stall :
  cover property (@(posedge clk) disable iff (!rst_n) copy_start ##1 1'b1);

endmodule
