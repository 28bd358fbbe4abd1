+incdir+rtl/include
dv/gates/pud_top_known.sv
dv/gates/tb_top_reset.sv
