// Test tops for one and two engines
module tb_cb_sched_e1;
  tb_cb_sched #(.ENGINES(1)) u_tb ();
endmodule

module tb_cb_sched_e2;
  tb_cb_sched #(.ENGINES(2)) u_tb ();
endmodule
