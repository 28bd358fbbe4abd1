+incdir+../../rtl/include
../../rtl/common/pud_fifo.v
../../rtl/common/pud_skid.v
../../rtl/common/pud_ram_1r1w.v
../models/fakeregfile_128x64.v
../../rtl/ulsch_rr/pud_ulsch_rr_tbuf.v
../../rtl/ulsch_rr/pud_ulsch_rr_drain.v
../../rtl/ulsch_rr/pud_ulsch_rr_cbuf.v
../../rtl/ulsch_rr/pud_ulsch_rr.v
../checkers/pud_stream_chk.sv
../checkers/pud_fifo_chk.sv
../checkers/pud_common_bind.sv
../checkers/pud_ulsch_rr_chk.sv
tb_ulsch_rr.sv
