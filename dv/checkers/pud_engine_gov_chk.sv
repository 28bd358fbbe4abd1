// Governor fields of each block, from its load to its header
//
// We take TIME ourselves in the first cycle of each block's APP load (the
// engine's state moving from idle to load) together with the block's
// MIN_ITER, ITER_LIMIT and GOV. When the block's header leaves, its T must be
// that TIME, its cap must lie between MIN_ITER and ITER_LIMIT (and be
// ITER_LIMIT without GOV), and it must have run at most its cap. The count of
// blocks checked is printed at the end, and the engine tests fail without it.
`include "pud_defs.vh"

module pud_engine_gov_chk (
    input wire                   clk,
    input wire                   rst_n,
    input wire [            1:0] state,
    input wire [`PUD_ECMD_W-1:0] cmd,
    input wire [`PUD_TIME_W-1:0] time_now,
    input wire                   m_dec_valid,
    input wire                   m_dec_ready,
    input wire                   m_dec_last,
    input wire [`PUD_DHDR_W-1:0] m_dec_hdr
);

  localparam S_IDLE = 2'd0;
  localparam S_LOAD = 2'd1;
  localparam SLOTS = 4;

  reg [1:0] state_prev_reg;
  reg first_beat_reg;
  reg [7:0] loaded_count_reg;
  reg [7:0] left_count_reg;
  reg [`PUD_TIME_W-1:0] stamp[0:SLOTS-1];
  reg [5:0] min_iter[0:SLOTS-1];
  reg [5:0] limit[0:SLOTS-1];
  reg gov[0:SLOTS-1];
  integer checked = 0;

  wire load_first = state == S_LOAD && state_prev_reg == S_IDLE;
  wire [1:0] head = left_count_reg[1:0];
  wire header_out = m_dec_valid && m_dec_ready && first_beat_reg;
  wire [5:0] cap = m_dec_hdr[`PUD_DHDR_CAP];
  wire [5:0] iters = m_dec_hdr[`PUD_DHDR_ITERS];

  always @(posedge clk) begin
    if (!rst_n) begin
      state_prev_reg   <= S_IDLE;
      first_beat_reg   <= 1'b1;
      loaded_count_reg <= 8'd0;
      left_count_reg   <= 8'd0;
    end else begin
      state_prev_reg <= state;
      if (m_dec_valid && m_dec_ready) first_beat_reg <= m_dec_last;
      if (load_first) begin
        stamp[loaded_count_reg[1:0]]    <= time_now;
        min_iter[loaded_count_reg[1:0]] <= cmd[`PUD_ECMD_MIN_ITER];
        limit[loaded_count_reg[1:0]]    <= cmd[`PUD_ECMD_ITER_LIMIT];
        gov[loaded_count_reg[1:0]]      <= cmd[`PUD_ECMD_GOV];
        loaded_count_reg                <= loaded_count_reg + 8'd1;
      end
      if (header_out) begin
        left_count_reg <= left_count_reg + 8'd1;
        checked <= checked + 1;
      end
    end
  end

  a_header_after_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_out |-> loaded_count_reg != left_count_reg)
  else $error("engine governor: a header left with no block loaded");

  a_stamp_at_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_out |-> m_dec_hdr[`PUD_DHDR_T] == stamp[head])
  else $error("engine governor: stamp %h, but TIME was %h in the first cycle of the load",
               m_dec_hdr[`PUD_DHDR_T], stamp[head]);

  a_cap_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_out |-> (gov[head] ? cap >= min_iter[head] : cap == limit[head]) && cap <= limit[head])
  else $error("engine governor: cap %0d outside MIN_ITER %0d to ITER_LIMIT %0d (GOV %0d)", cap,
               min_iter[head], limit[head], gov[head]);

  a_iters_in_cap :
  assert property (@(posedge clk) disable iff (!rst_n) header_out |-> iters >= 1 && iters <= cap)
  else $error("engine governor: %0d iterations against a cap of %0d", iters, cap);

  a_capped_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_out |-> m_dec_hdr[`PUD_DHDR_CAPPED] == (gov[head] && cap < limit[head]) &&
                     m_dec_hdr[`PUD_DHDR_GOV] == gov[head])
  else $error("engine governor: CAPPED or GOV of the header wrong");

  a_loads_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      loaded_count_reg - left_count_reg <= SLOTS)
  else $error("engine governor: more than %0d blocks between load and header", SLOTS);

  final $display("engine governor: %0d blocks checked", checked);

endmodule
