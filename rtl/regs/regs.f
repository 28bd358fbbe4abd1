rtl/regs/pud_regs_comp.v
rtl/regs/pud_regs.v
