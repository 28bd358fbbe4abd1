+incdir+../../rtl/include
+incdir+.
../../rtl/common/pud_fifo.v
../../rtl/common/pud_skid.v
../../rtl/sched/pud_soft_out.v
../../rtl/sched/pud_cb_decide.v
../../rtl/sched/pud_cb_sched.v
../checkers/pud_stream_chk.sv
../checkers/pud_fifo_chk.sv
../checkers/pud_common_bind.sv
../checkers/pud_cb_sched_chk.sv
../checkers/pud_soft_chk.sv
tb_cb_engine.sv
tb_cb_sched.sv
tb_cb_sched_tops.sv
