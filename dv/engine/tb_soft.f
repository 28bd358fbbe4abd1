+incdir+../../rtl/include
../../rtl/common/pud_ram_1r1w.v
../../rtl/common/pud_fifo.v
../../rtl/engine/pud_ldpc_pack.v
../../rtl/engine/pud_ldpc_soft.v
../models/fakeregfile_128x64.v
../checkers/pud_stream_chk.sv
tb_soft.sv
