+incdir+../../rtl/include
../../rtl/common/pud_fifo.v
../../rtl/common/pud_ram_1r1w.v
../models/fakeregfile_128x64.v
../../rtl/crc_deseg/pud_crc_deseg_crc.v
../../rtl/crc_deseg/pud_crc_deseg_pack.v
../../rtl/crc_deseg/pud_crc_deseg_ctx.v
../../rtl/crc_deseg/pud_crc_deseg.v
../checkers/pud_stream_chk.sv
../checkers/pud_fifo_chk.sv
../checkers/pud_common_bind.sv
../checkers/pud_crc_deseg_chk.sv
tb_crc_deseg.sv
