+incdir+rtl/include
dv/common/pud_axi_mem.sv
dv/tb/tb_axis_sink.sv
dv/tb/tb_llr_source.sv
dv/tb/tb_top.sv
dv/gates/pud_top_known.sv
