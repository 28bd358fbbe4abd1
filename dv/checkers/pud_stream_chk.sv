// Valid/ready handshake rules for one interface
module pud_stream_chk #(
    parameter WIDTH = 1,
    parameter string NAME = "stream"
) (
    input wire             clk,
    input wire             rst_n,
    input wire             valid,
    input wire             ready,
    input wire [WIDTH-1:0] data
);

  // Nothing is offered during reset
  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !valid)
  else $error("%s: valid asserted during reset", NAME);

  // An offer is held until taken
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid)
  else $error("%s: valid dropped before ready", NAME);

  a_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(data))
  else $error("%s: data changed while stalled", NAME);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid))
  else $error("%s: valid unknown", NAME);

  a_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !$isunknown(data))
  else $error("%s: data unknown while valid", NAME);

  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) valid && !ready);

endmodule
