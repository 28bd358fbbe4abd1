// Behavioural engine stand-in with two queued commands, one decode and one output buffer
`include "pud_defs.vh"

module tb_cb_engine #(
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
    output reg  [`PUD_DHDR_W-1:0] m_dec_hdr
);

  logic [`PUD_ECMD_W-1:0] cmds[$];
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

  // Readies are registered from the state after each edge, so the scheduler never
  // sees them change in the middle of a clock edge
  reg cmd_ready_reg;
  reg ld_ready_reg;

  assign s_cmd_ready = rst_n && cmd_ready_reg;
  assign s_ld_ready = rst_n && ld_ready_reg;

  function automatic [63:0] fold(input [`PUD_LINE_W-1:0] line);
    fold = line[63:0] ^ line[127:64] ^ line[191:128] ^ line[255:192];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cmds.delete();
      cmd_ready_reg <= 1'b1;
      ld_ready_reg <= 1'b0;
      sig = 64'd0;
      loaded = 1'b0;
      decoding = 1'b0;
      out_full = 1'b0;
      m_dec_valid <= 1'b0;
      stall = 1'b0;
    end else begin
      stall = ($urandom % 100) < 20;
      if (s_ld_valid && s_ld_ready) begin
        sig = {sig[62:0], sig[63]} ^ fold(s_ld_data);
        if (s_ld_last) begin
          loaded = 1'b1;
          loaded_cmd = cmds.pop_front();
          loaded_sig = sig;
          sig = 64'd0;
        end
      end
      if (s_cmd_valid && s_cmd_ready) cmds.push_back(s_cmd_data);

      // Decode time spreads widely so the engines finish out of order
      if (loaded && !decoding) begin
        decoding = 1'b1;
        loaded = 1'b0;
        decode_cmd = loaded_cmd;
        decode_sig = loaded_sig;
        decode_left = 1 + ($urandom % (4 + 40 * decode_cmd[`PUD_ECMD_ITER_LIMIT] / 8));
      end else if (decoding) begin
        decode_left = decode_left - 1;
        if (decode_left <= 0 && !out_full) begin
          decoding = 1'b0;
          out_full = 1'b1;
          out_cmd = decode_cmd;
          out_sig = decode_sig;
          out_beat = 0;
        end
      end

      if (m_dec_valid && m_dec_ready) begin
        out_beat = out_beat + 1;
        if (m_dec_last) out_full = 1'b0;
      end
      if (out_full) begin
        m_dec_valid <= 1'b1;
        m_dec_data <= out_sig + out_beat;
        m_dec_last <= out_beat == out_cmd[`PUD_ECMD_KP] % 4;
        m_dec_hdr <= {2'd0, out_cmd[`PUD_ECMD_ITER_LIMIT], out_cmd[`PUD_ECMD_TAG],
                      out_cmd[`PUD_ECMD_A], out_cmd[`PUD_ECMD_CRC_SEL], out_cmd[`PUD_ECMD_KP],
                      out_cmd[`PUD_ECMD_C], out_cmd[`PUD_ECMD_CB], out_cmd[`PUD_ECMD_SLOT]};
      end else begin
        m_dec_valid <= 1'b0;
      end
      cmd_ready_reg <= cmds.size() < 2;
      ld_ready_reg <= cmds.size() > 0 && !loaded && !stall;
    end
  end

endmodule
