+incdir+rtl/include
rtl/common/pud_ram_1r1w.v
rtl/common/pud_fifo.v
rtl/common/pud_skid.v
rtl/regs/pud_regs_fifo.v
rtl/regs/pud_regs_comp.v
rtl/regs/pud_regs.v
