// Proof harness of the whole engine at 32 lanes: every block decides within its iteration budget
`include "pud_defs.vh"

module engine_formal (
    input wire       clk,
    input wire       in_rst_n,
    input wire       in_bg2,
    input wire [5:0] in_rows,
    input wire [5:0] in_iter_limit,
    input wire       in_es_syn,
    input wire       in_es_crc,
    input wire       in_gov,
    input wire [5:0] in_min_iter,
    input wire [31:0] in_deadline,
    input wire [8:0] in_t_iter,
    input wire [31:0] in_time_now
);

  localparam Z_LANES = 32;
  localparam ZC = 2;
  localparam IDLE_LIMIT = 12;
  localparam TIME_W = 12;
`ifdef ENGINE_WIDE
  localparam DECIDED_BY = 258;
`else
  localparam DECIDED_BY = 233;
`endif
`ifdef ENGINE_WEAK_BOUND
  // No idle slots and a short tail on purpose: this run must find a counterexample
  localparam IDLE_ALLOWANCE = 0;
  localparam DECIDE_TAIL = 32;
`else
  localparam IDLE_ALLOWANCE = IDLE_LIMIT;
  localparam DECIDE_TAIL = 54;
`endif

  // Reset in the first cycle, never again
  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  wire rst_n = !init_reg && in_rst_n;
  always @(*) assume (init_reg || in_rst_n);

  // One block of one line at Zc = 2, sent at reset, with every command field
  // that steers the decode chosen freely in the first cycle and then held
  reg cfg_bg2_reg;
  reg [5:0] cfg_rows_reg;
  reg [5:0] cfg_limit_reg;
  reg cfg_es_syn_reg;
  reg cfg_es_crc_reg;
  reg cfg_gov_reg;
  reg [5:0] cfg_min_iter_reg;
  reg [31:0] cfg_deadline_reg;
  reg [8:0] cfg_t_iter_reg;

  always @(posedge clk) begin
    if (init_reg) begin
      cfg_gov_reg      <= in_gov;
      cfg_min_iter_reg <= in_min_iter;
      cfg_deadline_reg <= in_deadline;
      cfg_t_iter_reg   <= in_t_iter;
      cfg_bg2_reg    <= in_bg2;
      cfg_rows_reg   <= in_rows;
      cfg_limit_reg  <= in_iter_limit;
      cfg_es_syn_reg <= in_es_syn;
      cfg_es_crc_reg <= in_es_crc;
    end
  end

  // Blocks that decide within the proof's depth: BG1 at 4 rows with one
  // iteration and BG2 at 4 to 6 rows with up to two, or in the wide run BG1
  // at 4 to 6 rows with one and BG2 with up to three
  always @(*) assume (cfg_rows_reg >= 6'd4 && cfg_rows_reg <= 6'd6);
`ifdef ENGINE_WIDE
  always @(*) assume (cfg_limit_reg >= 6'd1 && cfg_limit_reg <= (cfg_bg2_reg ? 6'd3 : 6'd1));
`else
  always @(*) assume (cfg_bg2_reg || cfg_rows_reg == 6'd4);
  always @(*) assume (cfg_limit_reg >= 6'd1 && cfg_limit_reg <= (cfg_bg2_reg ? 6'd2 : 6'd1));
`endif

  // A governed block may get any deadline, T_ITER and MIN_ITER, and TIME is
  // free in every cycle, so its cap and backstop take any value they can
  always @(*) assume (cfg_min_iter_reg >= 6'd1 && cfg_min_iter_reg <= cfg_limit_reg);

  wire [4:0] cfg_kb = cfg_bg2_reg ? 5'd10 : 5'd22;
  reg [`PUD_ECMD_W-1:0] cmd;

  always @(*) begin
    cmd                       = {`PUD_ECMD_W{1'b0}};
    cmd[`PUD_ECMD_C]          = 8'd1;
    cmd[`PUD_ECMD_BG]         = cfg_bg2_reg;
    cmd[`PUD_ECMD_ZC]         = ZC;
    cmd[`PUD_ECMD_KP]         = cfg_kb * ZC;
    cmd[`PUD_ECMD_NF_LEN]     = 15'd32;
    cmd[`PUD_ECMD_ROWS]       = cfg_rows_reg;
    cmd[`PUD_ECMD_ITER_LIMIT] = cfg_limit_reg;
    cmd[`PUD_ECMD_ES_SYN]     = cfg_es_syn_reg;
    cmd[`PUD_ECMD_ES_CRC]     = cfg_es_crc_reg;
    cmd[`PUD_ECMD_GOV]        = cfg_gov_reg;
    cmd[`PUD_ECMD_MIN_ITER]   = cfg_min_iter_reg;
    cmd[`PUD_ECMD_DEADLINE]   = cfg_deadline_reg;
    cmd[`PUD_ECMD_T_ITER]     = cfg_t_iter_reg;
  end

  wire cmd_ready;
  wire ld_ready;
  reg cmd_sent_reg;
  reg line_sent_reg;
  wire cmd_valid = rst_n && !cmd_sent_reg;
  wire ld_valid = rst_n && !line_sent_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_sent_reg  <= 1'b0;
      line_sent_reg <= 1'b0;
    end else begin
      if (cmd_valid && cmd_ready) cmd_sent_reg <= 1'b1;
      if (ld_valid && ld_ready) line_sent_reg <= 1'b1;
    end
  end

  wire dec_valid;
  wire [`PUD_DEC_W-1:0] dec_data;
  wire dec_last;
  wire [`PUD_DHDR_W-1:0] dec_hdr;
  wire idle;
  wire stat_valid;
  wire [`PUD_ITER_W-1:0] stat_iters;
  wire [15:0] stat_cycles;

  pud_ldpc_engine #(
      .Z_LANES(Z_LANES)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_cmd_valid(cmd_valid),
      .s_cmd_ready(cmd_ready),
      .s_cmd_data (cmd),
      .s_ld_valid (ld_valid),
      .s_ld_ready (ld_ready),
      .s_ld_data  ({`PUD_LINE_W{1'b0}}),
      .s_ld_last  (1'b1),
      .m_dec_valid(dec_valid),
      .m_dec_ready(1'b1),
      .m_dec_data (dec_data),
      .m_dec_last (dec_last),
      .m_dec_hdr  (dec_hdr),
      .m_soft_ready(1'b1),
      // verilator lint_off PINCONNECTEMPTY
      .m_soft_valid(),
      .m_soft_data(),
      .m_soft_last(),
      .m_soft_hdr (),
      // verilator lint_on PINCONNECTEMPTY
      .quiesce    (1'b0),
      .idle       (idle),
      .stat_valid (stat_valid),
      .stat_iters (stat_iters),
      .stat_cycles(stat_cycles),
      .time_now   (in_time_now),
      // verilator lint_off PINCONNECTEMPTY
      .start_eta  ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Edges of the first ROWS rows of each graph
  function [8:0] active_edges;
    input bg2;
    input [5:0] rows;
    begin
      case ({bg2, rows})
        {1'b0, 6'd4}: active_edges = 9'd76;
        {1'b0, 6'd5}: active_edges = 9'd79;
        {1'b0, 6'd6}: active_edges = 9'd87;
        {1'b1, 6'd4}: active_edges = 9'd36;
        {1'b1, 6'd5}: active_edges = 9'd40;
        {1'b1, 6'd6}: active_edges = 9'd46;
        default: active_edges = 9'd0;
      endcase
    end
  endfunction

  // Decode of the block in flight, from its load end to its decision
  wire [`PUD_ECMD_W-1:0] held = dut.cmd_reg;
  wire held_bg2 = held[`PUD_ECMD_BG];
  wire [5:0] held_limit = held[`PUD_ECMD_ITER_LIMIT];
  wire [8:0] held_edges = active_edges(held_bg2, held[`PUD_ECMD_ROWS]);
  wire [4:0] held_kb = held_bg2 ? 5'd10 : 5'd22;
  wire [TIME_W-1:0] bound = held_limit * (held_edges + IDLE_ALLOWANCE) + held_kb + DECIDE_TAIL;
  wire [TIME_W-1:0] least = stat_iters * held_edges + held_kb + 8;

  reg decoding_reg;
  reg decided_reg;
  reg [8:0] step_reg;
  reg [TIME_W-1:0] elapsed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      decoding_reg <= 1'b0;
      decided_reg  <= 1'b0;
      step_reg     <= 9'd0;
    end else begin
      if (dut.load_done) decoding_reg <= 1'b1;
      else if (stat_valid) decoding_reg <= 1'b0;
      if (stat_valid) decided_reg <= 1'b1;
      if (step_reg != 9'h1ff) step_reg <= step_reg + 9'd1;
    end
    elapsed_reg <= dut.load_done ? {TIME_W{1'b0}} : elapsed_reg + 1'b1;
  end

  always @(*) begin
    if (rst_n) begin
      if (decoding_reg) assert (elapsed_reg < bound);
      if (stat_valid) assert (decoding_reg && stat_iters >= 6'd1 && stat_iters <= held_limit);
      if (stat_valid) assert (elapsed_reg >= least);
      // The cap lies between MIN_ITER and ITER_LIMIT, and no block runs past it
      if (stat_valid) assert (stat_iters <= dut.iter_cap && dut.iter_cap <= held_limit &&
                              (held[`PUD_ECMD_GOV] ? dut.iter_cap >= held[`PUD_ECMD_MIN_ITER] :
                                                     dut.iter_cap == held_limit));
      // The block has decided inside the depth, so no check above is cut short
      if (step_reg == DECIDED_BY) assert (decided_reg);
    end
  end

endmodule
