// Ingest rules: reset, credits, beat link timing and queue bounds
module pud_ingest_chk #(
    parameter LLR_LANES = 16,
    parameter CNT_W = $clog2(LLR_LANES + 1)
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   tvalid,
    input wire                   tready,
    input wire                   credit_take,
    input wire                   credit_ok,
    input wire                   beat_valid,
    input wire [CNT_W-1:0]       beat_cnt,
    input wire [LLR_LANES*8-1:0] beat_data,
    input wire [LLR_LANES-1:0]   beat_scr,
    input wire                   srec_take,
    input wire [16:0]            srec_nllr,
    input wire                   state_push,
    input wire                   state_push_ready,
    input wire                   err_valid,
    input wire [7:0]             err_flags,
    input wire                   close_valid,
    input wire                   plan_valid,
    input wire                   plan_ready,
    input wire                   djob_valid,
    input wire                   djob_ready,
    input wire                   sym_left_zero,
    input wire                   sym_start,
    input wire                   sym_start_copy
);

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !tready)
  else $error("pud_ingest: tready during reset");

  a_take_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) credit_take |-> credit_ok)
  else $error("pud_ingest: beat committed without credit");

  a_link_follows_take :
  assert property (@(posedge clk) disable iff (!rst_n) credit_take |-> ##2 beat_valid)
  else $error("pud_ingest: committed beat did not reach the link");

  a_link_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> (beat_cnt != 0 && beat_cnt <= LLR_LANES))
  else $error("pud_ingest: beat count out of range");

  // Lanes past the count are zero
  logic [LLR_LANES-1:0] upper_nonzero;
  always_comb begin
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      upper_nonzero[lane] = (lane >= beat_cnt) && (beat_data[8*lane+:8] != 8'd0 || beat_scr[lane]);
    end
  end

  a_link_upper_zero :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> upper_nonzero == '0)
  else $error("pud_ingest: lanes past the count are not zero");

  // No -128 leaves the ingest
  logic [LLR_LANES-1:0] at_minimum;
  always_comb begin
    for (int lane = 0; lane < LLR_LANES; lane++) at_minimum[lane] = (beat_data[8*lane+:8] == 8'h80);
  end

  a_link_range :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> at_minimum == '0)
  else $error("pud_ingest: -128 on the beat link");

  a_symbol_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) srec_take |-> srec_nllr != 0)
  else $error("pud_ingest: symbol record with no LLRs");

  a_state_room :
  assert property (@(posedge clk) disable iff (!rst_n) state_push |-> state_push_ready)
  else $error("pud_ingest: state queue overflow");

  a_error_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> err_flags != 8'd0)
  else $error("pud_ingest: error event without a flag");

  // The register file takes a job's flags only with its close
  a_error_with_close :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> close_valid)
  else $error("pud_ingest: error event without the job's close");

  a_plan_push :
  assert property (@(posedge clk) plan_valid |-> plan_ready && rst_n)
  else $error("pud_ingest: plan record offered without room");

  a_djob_push :
  assert property (@(posedge clk) djob_valid |-> djob_ready && rst_n)
  else $error("pud_ingest: job record offered without room");

  a_sym_start_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      sym_start == sym_left_zero && sym_start_copy == sym_left_zero)
  else $error("pud_ingest: symbol start flags differ from the LLR count");

  c_credit_stall :
  cover property (@(posedge clk) disable iff (!rst_n) tvalid && !credit_ok);

endmodule
