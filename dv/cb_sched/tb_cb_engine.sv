// Behavioural engine stand-in with two queued commands, one decode, one output buffer and one soft buffer
`include "pud_defs.vh"

package tb_cb_pkg;

  // Header fields that the scheduler passes through, stop reason and CAPPED
  // taken from spare command bits
  function automatic [`PUD_DHDR_W-1:0] expected_header(input [`PUD_ECMD_W-1:0] cmd);
    expected_header = '0;
    expected_header[`PUD_DHDR_SLOT] = cmd[`PUD_ECMD_SLOT];
    expected_header[`PUD_DHDR_CB] = cmd[`PUD_ECMD_CB];
    expected_header[`PUD_DHDR_C] = cmd[`PUD_ECMD_C];
    expected_header[`PUD_DHDR_KP] = cmd[`PUD_ECMD_KP];
    expected_header[`PUD_DHDR_CRC_SEL] = cmd[`PUD_ECMD_CRC_SEL];
    expected_header[`PUD_DHDR_A] = cmd[`PUD_ECMD_A];
    expected_header[`PUD_DHDR_TAG] = cmd[`PUD_ECMD_TAG];
    expected_header[`PUD_DHDR_ITERS] = cmd[`PUD_ECMD_ITER_LIMIT];
    expected_header[`PUD_DHDR_STOP] = cmd[`PUD_ECMD_OFFSET] >> 2;
    expected_header[`PUD_DHDR_CAP] = cmd[`PUD_ECMD_ITER_LIMIT];
    expected_header[`PUD_DHDR_T] = cmd[`PUD_ECMD_DEADLINE] ^ 32'h5a5a5a5a;
    expected_header[`PUD_DHDR_DURATION] = cmd[`PUD_ECMD_F] + 16'h0100;
    expected_header[`PUD_DHDR_CAPPED] = cmd[`PUD_ECMD_OFFSET] & 4'h1;
    expected_header[`PUD_DHDR_GOV] = cmd[`PUD_ECMD_GOV];
    expected_header[`PUD_DHDR_CBS] = cmd[`PUD_ECMD_CBS];
    expected_header[`PUD_DHDR_DEADLINE] = cmd[`PUD_ECMD_DEADLINE];
  endfunction

  // Soft packet of a block with SOFT: 1 to 7 lines from spare command bits
  function automatic integer soft_lines(input [`PUD_ECMD_W-1:0] cmd);
    soft_lines = 1 + cmd[`PUD_ECMD_NF_LEN] % 7;
  endfunction

  function automatic [`PUD_LINE_W-1:0] soft_line(input [63:0] sig, input integer line);
    soft_line = {sig ^ 64'h0123_4567_89ab_cdef, ~sig, sig + line, 32'd0, line};
  endfunction

  function automatic [`PUD_SHDR_W-1:0] soft_header(input [`PUD_ECMD_W-1:0] cmd);
    soft_header = '0;
    soft_header[`PUD_SHDR_SLOT] = cmd[`PUD_ECMD_SLOT];
    soft_header[`PUD_SHDR_CB] = cmd[`PUD_ECMD_CB];
    soft_header[`PUD_SHDR_LAST_CB] = cmd[`PUD_ECMD_CB] == cmd[`PUD_ECMD_C] - 1'b1;
    soft_header[`PUD_SHDR_TAG] = cmd[`PUD_ECMD_TAG];
  endfunction

endpackage

module tb_cb_engine
  import tb_cb_pkg::*;
#(
    parameter SEED = 1
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   s_cmd_valid,
    output wire                   s_cmd_ready,
    input  wire [`PUD_ECMD_W-1:0] s_cmd_data,
    input  wire                   s_ld_valid,
    output wire                   s_ld_ready,
    input  wire [`PUD_LINE_W-1:0] s_ld_data,
    input  wire                   s_ld_last,
    output reg                    m_dec_valid,
    input  wire                   m_dec_ready,
    output reg  [ `PUD_DEC_W-1:0] m_dec_data,
    output reg                    m_dec_last,
    output reg  [`PUD_DHDR_W-1:0] m_dec_hdr,
    output reg  [ `PUD_ETA_W-1:0] start_eta,
    output reg                    m_soft_valid,
    input  wire                   m_soft_ready,
    output reg  [`PUD_LINE_W-1:0] m_soft_data,
    output reg                    m_soft_last,
    output reg  [`PUD_SHDR_W-1:0] m_soft_hdr
);

  logic [`PUD_ECMD_W-1:0] cmds[$];
  integer times[$];
  integer loaded_time;
  logic [63:0] sig;
  logic loading;
  logic [`PUD_ECMD_W-1:0] decode_cmd;
  logic [63:0] decode_sig;
  integer decode_left;
  logic decoding;
  logic [`PUD_ECMD_W-1:0] out_cmd;
  logic [63:0] out_sig;
  integer out_beat;
  logic out_full;
  logic loaded;
  logic [`PUD_ECMD_W-1:0] loaded_cmd;
  logic [63:0] loaded_sig;
  logic stall;
  logic soft_full;
  logic [`PUD_ECMD_W-1:0] soft_cmd;
  logic [63:0] soft_sig;
  integer soft_line_count;
  integer soft_waits = 0;

  // Readies are registered from the state after each edge, so the scheduler never
  // sees them change in the middle of a clock edge
  reg cmd_ready_reg;
  reg ld_ready_reg;

  assign s_cmd_ready = rst_n && cmd_ready_reg;
  assign s_ld_ready  = rst_n && ld_ready_reg;

  function automatic [63:0] fold(input [`PUD_LINE_W-1:0] line);
    fold = line[63:0] ^ line[127:64] ^ line[191:128] ^ line[255:192];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cmds.delete();
      times.delete();
      start_eta <= {`PUD_ETA_W{1'b0}};
      cmd_ready_reg <= 1'b1;
      ld_ready_reg <= 1'b0;
      sig = 64'd0;
      loaded = 1'b0;
      decoding = 1'b0;
      out_full = 1'b0;
      m_dec_valid <= 1'b0;
      stall = 1'b0;
      soft_full = 1'b0;
      m_soft_valid <= 1'b0;
    end else begin
      stall = ($urandom % 100) < 20;
      if (s_ld_valid && s_ld_ready) begin
        sig = {sig[62:0], sig[63]} ^ fold(s_ld_data);
        if (s_ld_last) begin
          loaded = 1'b1;
          loaded_cmd = cmds.pop_front();
          loaded_time = times.pop_front();
          loaded_sig = sig;
          sig = 64'd0;
        end
      end
      // Decode time is drawn when the command arrives, so the start estimate
      // can add up the blocks ahead. Directed blocks (TAG bit 15) take 100
      // cycles an iteration.
      if (s_cmd_valid && s_cmd_ready) begin
        cmds.push_back(s_cmd_data);
        if (s_cmd_data[`PUD_ECMD_TAG] & 16'h8000)
          times.push_back(100 * s_cmd_data[`PUD_ECMD_ITER_LIMIT]);
        else times.push_back(1 + ($urandom % (4 + 40 * s_cmd_data[`PUD_ECMD_ITER_LIMIT] / 8)));
      end

      // A block with SOFT cannot finish while the soft buffer still holds the previous packet
      if (m_soft_valid && m_soft_ready) begin
        soft_line_count = soft_line_count + 1;
        if (m_soft_last) soft_full = 1'b0;
      end

      // Decode time spreads widely so the engines finish out of order
      if (loaded && !decoding) begin
        decoding = 1'b1;
        loaded = 1'b0;
        decode_cmd = loaded_cmd;
        decode_sig = loaded_sig;
        decode_left = loaded_time;
      end else if (decoding) begin
        decode_left = decode_left - 1;
        if (decode_left <= 0 && !out_full && decode_cmd[`PUD_ECMD_SOFT] && soft_full)
          soft_waits = soft_waits + 1;
        if (decode_left <= 0 && !out_full && !(decode_cmd[`PUD_ECMD_SOFT] && soft_full)) begin
          decoding = 1'b0;
          out_full = 1'b1;
          out_cmd  = decode_cmd;
          out_sig  = decode_sig;
          out_beat = 0;
          if (decode_cmd[`PUD_ECMD_SOFT]) begin
            soft_full = 1'b1;
            soft_cmd = decode_cmd;
            soft_sig = decode_sig;
            soft_line_count = 0;
          end
        end
      end

      if (m_dec_valid && m_dec_ready) begin
        out_beat = out_beat + 1;
        if (m_dec_last) out_full = 1'b0;
      end
      if (out_full) begin
        m_dec_valid <= 1'b1;
        m_dec_data  <= out_sig + out_beat;
        m_dec_last  <= out_beat == out_cmd[`PUD_ECMD_KP] % 4;
        m_dec_hdr   <= expected_header(out_cmd);
      end else begin
        m_dec_valid <= 1'b0;
      end
      // Soft lines with random gaps; an offer is held until taken
      if (!m_soft_valid || m_soft_ready) begin
        m_soft_valid <= soft_full && ($urandom % 100) >= 25;
        m_soft_data <= soft_line(soft_sig, soft_line_count);
        m_soft_last <= soft_line_count == soft_lines(soft_cmd) - 1;
        m_soft_hdr <= soft_header(soft_cmd);
      end
      cmd_ready_reg <= cmds.size() < 2;
      begin
        integer eta;
        eta = (decoding && decode_left > 0) ? decode_left : 0;
        if (loaded) eta = eta + loaded_time;
        foreach (times[k]) eta = eta + times[k];
        start_eta <= eta;
      end
      ld_ready_reg <= cmds.size() > 0 && !loaded && !stall;
    end
  end

endmodule
