+incdir+../../rtl/include
../../rtl/common/pud_fifo.v
../../rtl/common/pud_ram_1r1w.v
../models/fakeregfile_128x64.v
../../rtl/frontend/pud_fe_divider.v
../../rtl/frontend/pud_fe_lifting.v
../../rtl/frontend/pud_fe_uci.v
../../rtl/frontend/pud_fe_fetch.v
../../rtl/frontend/pud_fe_chain.v
../../rtl/frontend/pud_fe_calc.v
../../rtl/frontend/pud_fe_srec_out.v
../../rtl/frontend/pud_fe_hblk_out.v
../../rtl/frontend/pud_fe_iter_rom.v
../../rtl/frontend/pud_fe_ecmd_out.v
../../rtl/frontend/pud_fe_region.v
../../rtl/frontend/pud_fe_resume.v
../../rtl/frontend/pud_frontend.v
../checkers/pud_stream_chk.sv
../checkers/pud_fifo_chk.sv
../checkers/pud_common_bind.sv
../checkers/pud_frontend_chk.sv
tb_frontend.sv
