// Registered queue ready against the queue's own
module pud_room_chk #(
    parameter NAME = "queue"
) (
    input wire clk,
    input wire rst_n,
    input wire room,
    input wire queue_ready
);

  a_room_exact :
  assert property (@(posedge clk) disable iff (!rst_n) room == queue_ready)
  else $error("%s: registered ready differs from the queue's own", NAME);

endmodule
