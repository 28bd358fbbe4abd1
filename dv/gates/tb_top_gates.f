+incdir+rtl/include
dv/models/fakeram7_256x256.v
dv/models/fakeram7_64x256.v
dv/models/fakeregfile_128x64.v
dv/common/pud_axi_mem.sv
dv/tb/tb_axis_sink.sv
dv/tb/tb_llr_source.sv
dv/tb/tb_top.sv
dv/gates/pud_top_known.sv
