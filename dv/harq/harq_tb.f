+incdir+../../rtl/include
../../rtl/common/pud_ram_1r1w.v
../../rtl/common/pud_fifo.v
../../rtl/common/pud_skid.v
../../rtl/harq/pud_harq_lineq.v
../../rtl/harq/pud_harq_hazard.v
../../rtl/harq/pud_harq_rd.v
../../rtl/harq/pud_harq_rob.v
../../rtl/harq/pud_harq_cmb.v
../../rtl/harq/pud_harq_wr.v
../../rtl/harq/pud_harq_resume.v
../../rtl/harq/pud_harq_pin.v
../../rtl/harq/pud_harq_jobs.v
../../rtl/harq/pud_harq.v
../models/fakeregfile_128x64.v
../common/pud_axi_mem.sv
../checkers/pud_stream_chk.sv
../checkers/pud_fifo_chk.sv
../checkers/pud_common_bind.sv
../checkers/pud_harq_chk.sv
../checkers/pud_harq_wr_chk.sv
../checkers/pud_harq_wr_bind.sv
../checkers/pud_harq_copy_chk.sv
../checkers/pud_harq_park_chk.sv
tb_harq.sv
