+incdir+../../rtl/include
../../rtl/common/pud_fifo.v
../../rtl/regs/pud_regs_fifo.v
../../rtl/regs/pud_regs_comp.v
../../rtl/regs/pud_regs.v
../checkers/pud_stream_chk.sv
../checkers/pud_fifo_chk.sv
../checkers/pud_common_bind.sv
../checkers/pud_regs_chk.sv
tb_regs.sv
