// HARQ combine checks of parking: the shared read port, the command port and
// the park ring
module pud_harq_park_chk (
    input wire clk,
    input wire rst_n,
    input wire line_read,
    input wire res_read,
    input wire res_step,
    input wire fire,
    input wire park,
    input wire lord_valid,
    input wire lord_resume,
    input wire region_cmd,
    input wire copy_cmd,
    input wire ring_wait,
    input wire id_restart
);

  // The reorder buffer has one read port
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(line_read && res_read))
  else $error("pud_harq: combine and resume read the reorder buffer in one cycle");

  // A streamed line starts only in its turn of the lord bits, and a resumed
  // line only in a resume's turn
  a_stream_turn :
  assert property (@(posedge clk) disable iff (!rst_n) fire && !park |-> lord_valid && !lord_resume)
  else $error("pud_harq: streamed line out of lord order");

  a_resume_turn :
  assert property (@(posedge clk) disable iff (!rst_n) res_step |-> lord_valid && lord_resume && !(fire && !park))
  else $error("pud_harq: resumed line out of lord order");

  // A park ring copy command never meets a region command
  a_command_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(region_cmd && copy_cmd))
  else $error("pud_harq: two burst commands in one cycle");

  c_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) ring_wait);

  c_id_restart :
  cover property (@(posedge clk) disable iff (!rst_n) id_restart);

endmodule

bind pud_harq_cmb pud_harq_park_chk u_park_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .line_read  (line_read),
    .res_read   (res_read),
    .res_step   (res_step),
    .fire       (fire),
    .park       (park),
    .lord_valid (lord_valid),
    .lord_resume(lord_resume),
    .region_cmd (region_cmd),
    .copy_cmd   (copy_cmd_valid_reg),
    .ring_wait  (cmb_valid && s_cbl_valid && decided && !ring_ok),
    .id_restart (id_restart)
);
