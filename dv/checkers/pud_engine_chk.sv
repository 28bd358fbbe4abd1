// Engine checks: handshakes, no lost update, decode time bound
`include "pud_defs.vh"

module pud_engine_chk #(
    parameter Z_LANES = 384
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      s_cmd_valid,
    input wire                      s_cmd_ready,
    input wire [   `PUD_ECMD_W-1:0] s_cmd_data,
    input wire                      s_ld_valid,
    input wire                      s_ld_ready,
    input wire [             255:0] s_ld_data,
    input wire                      s_ld_last,
    input wire                      m_dec_valid,
    input wire                      m_dec_ready,
    input wire [              63:0] m_dec_data,
    input wire                      m_dec_last,
    input wire [   `PUD_DHDR_W-1:0] m_dec_hdr,
    input wire                      stat_valid,
    input wire                      quiesce,
    // APP write and read points
    input wire [               1:0] state,
    input wire                      app_wr_en,
    input wire [               6:0] app_wr_addr,
    input wire [Z_LANES*10-1:0]     app_wr_data,
    input wire                      reread_valid,
    input wire [               6:0] reread_col,
    input wire [Z_LANES*10-1:0]     reread_value,
    input wire [Z_LANES*10-1:0]     reread_sum,
    input wire                      read_valid,
    input wire [               6:0] read_col,
    input wire [Z_LANES*10-1:0]     read_value,
    input wire                      fwd_near,
    input wire                      fwd_far,
    input wire                      flush,
    input wire [               4:0] row_level,
    input wire [   `PUD_ECMD_W-1:0] cmd,
    // Kept register copies and the registers or sums they stand for
    input wire [               6:0] app_rd_addr,
    input wire [               6:0] read_col_r0,
    input wire [               6:0] reread_addr,
    input wire [               6:0] reread_col_w2,
    input wire                      copy_rd_valid,
    input wire [               6:0] copy_rd_col,
    input wire                      out_load,
    input wire                      out_load_copy,
    input wire [               6:0] load_addr,
    input wire [               6:0] load_count,
    input wire [               7:0] clear_copies,
    input wire [               7:0] fwd_near_copies,
    input wire [               7:0] fwd_far_copies,
    input wire [               5:0] line_left,
    input wire [               5:0] line_index,
    input wire [               5:0] queue_rd_addr,
    input wire [               5:0] queue_rd_sum,
    input wire                      queue_wr_valid,
    input wire [               5:0] queue_wr_addr,
    input wire [               5:0] queue_wr_sum
);

  // Handshakes
  pud_stream_chk #(.WIDTH(`PUD_ECMD_W), .NAME("engine cmd")) u_cmd_chk (
      .clk(clk), .rst_n(rst_n), .valid(s_cmd_valid), .ready(s_cmd_ready), .data(s_cmd_data));
  pud_stream_chk #(.WIDTH(257), .NAME("engine ld")) u_ld_chk (
      .clk(clk), .rst_n(rst_n), .valid(s_ld_valid), .ready(s_ld_ready),
      .data({s_ld_last, s_ld_data}));
  pud_stream_chk #(.WIDTH(65 + `PUD_DHDR_W), .NAME("engine dec")) u_dec_chk (
      .clk(clk), .rst_n(rst_n), .valid(m_dec_valid), .ready(m_dec_ready),
      .data({m_dec_hdr, m_dec_last, m_dec_data}));

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_cmd_ready && !s_ld_ready)
  else $error("engine: ready asserted during reset");

  a_quiesce_holds_commands :
  assert property (@(posedge clk) disable iff (!rst_n) quiesce |-> !s_cmd_ready)
  else $error("engine: command taken while quiesced");

  // Header stable over a block
  logic in_block;
  always @(posedge clk) begin
    if (!rst_n) in_block <= 1'b0;
    else if (m_dec_valid && m_dec_ready) in_block <= !m_dec_last;
  end

  a_header_stable :
  assert property (@(posedge clk) disable iff (!rst_n) in_block |-> $stable(m_dec_hdr))
  else $error("engine: header changed inside a block");

  // Shadow of the APP memory with every write applied at its sum
  logic [Z_LANES*10-1:0] shadow[0:67];
  always @(posedge clk) begin
    if (state == 2'd1 && app_wr_en) shadow[app_wr_addr] <= app_wr_data;
    else if (reread_valid && !flush) shadow[reread_col] <= reread_sum;
  end

  // No re-read misses an earlier write, and every read sees all writes issued before it
  a_reread_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) reread_valid |-> reread_value == shadow[reread_col])
  else $error("engine: re-read of column %0d missed a pending write", reread_col);

  a_read_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> read_value == shadow[read_col])
  else $error("engine: read of column %0d missed a write issued before it", read_col);

  // Same-column writes one and two cycles apart
  int near_hits = 0;
  int far_hits = 0;
  always @(posedge clk) begin
    if (reread_valid && fwd_near) near_hits++;
    if (reread_valid && fwd_far) far_hits++;
  end

  c_write_one_apart : cover property (@(posedge clk) reread_valid && fwd_near);
  c_write_two_apart : cover property (@(posedge clk) reread_valid && fwd_far);

  // Rows waiting for their writes fit the row queues
  a_row_queue :
  assert property (@(posedge clk) disable iff (!rst_n) row_level <= 5'd8)
  else $error("engine: row queue overflow");

  // Register copies that split fanout must always equal what they copy
  a_app_read_copy :
  assert property (@(posedge clk) disable iff (!rst_n) app_rd_addr === read_col_r0)
  else $error("engine: APP read address copy %0d differs from column %0d",
          $sampled(app_rd_addr), $sampled(read_col_r0));

  // The soft copy takes the re-read address between a stop and the next decode
  reg copy_taken;
  reg [6:0] copy_col;

  always @(posedge clk) begin
    copy_taken <= rst_n && copy_rd_valid;
    copy_col   <= copy_rd_col;
  end

  a_reread_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      reread_addr === (copy_taken ? copy_col : reread_col_w2))
  else $error("engine: re-read address copy %0d differs from column %0d",
          $sampled(reread_addr), $sampled(reread_col_w2));

  a_out_load_copy :
  assert property (@(posedge clk) disable iff (!rst_n) out_load_copy === out_load)
  else $error("engine: output load copy %b differs from the output load %b", $sampled(out_load_copy),
          $sampled(out_load));

  a_load_address_copy :
  assert property (@(posedge clk) disable iff (!rst_n) state == 2'd1 |-> load_addr === load_count)
  else $error("engine: channel buffer address %0d differs from load count %0d",
          $sampled(load_addr), $sampled(load_count));

  a_clear_copies :
  assert property (@(posedge clk) disable iff (!rst_n) clear_copies == '0 || clear_copies == '1)
  else $error("engine: channel buffer clear copies differ: %b", $sampled(clear_copies));

  a_forward_near_copies :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_near_copies == {8{fwd_near}})
  else $error("engine: early forward select %b differs from the compare %b",
          $sampled(fwd_near_copies), $sampled(fwd_near));

  a_forward_far_copies :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_far_copies == {8{fwd_far}})
  else $error("engine: early forward select %b differs from the compare %b",
          $sampled(fwd_far_copies), $sampled(fwd_far));

  a_line_left :
  assert property (@(posedge clk) disable iff (!rst_n) line_left == 6'd32 - line_index)
  else $error("engine: channel buffer lanes left %0d with line index %0d",
          $sampled(line_left), $sampled(line_index));

  a_queue_read_address :
  assert property (@(posedge clk) disable iff (!rst_n) queue_rd_addr === queue_rd_sum)
  else $error("engine: edge queue read address %0d differs from its sum %0d",
          $sampled(queue_rd_addr), $sampled(queue_rd_sum));

  a_queue_write_address :
  assert property (@(posedge clk) disable iff (!rst_n) queue_wr_valid |-> queue_wr_addr === queue_wr_sum)
  else $error("engine: edge queue write address %0d differs from its sum %0d",
          $sampled(queue_wr_addr), $sampled(queue_wr_sum));

  // A block decides within its iteration limit times its iteration length plus a fixed tail
  int load_cycles = -1;
  int bound;
  always @(posedge clk) begin
    if (!rst_n) begin
      load_cycles <= -1;
    end else if (state == 2'd1 && load_cycles < 0) begin
      load_cycles <= 0;
    end else if (load_cycles >= 0) begin
      load_cycles <= stat_valid ? -1 : load_cycles + 1;
    end
  end

  always_comb begin
    bound = (cmd[`PUD_ECMD_BG] ? 52 : 68) + 8 + cmd[`PUD_ECMD_ITER_LIMIT] *
            (cmd[`PUD_ECMD_BG] ? 197 + 12 : 316 + 12) + 80;
  end

  a_decode_bound :
  assert property (@(posedge clk) disable iff (!rst_n) load_cycles <= bound)
  else $error("engine: block took more than %0d cycles from its load", bound);

endmodule
