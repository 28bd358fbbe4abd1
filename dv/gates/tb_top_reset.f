+incdir+rtl/include
dv/models/fakeram7_256x256.v
dv/models/fakeram7_64x256.v
dv/models/fakeregfile_128x64.v
dv/gates/pud_top_known.sv
dv/gates/tb_top_reset.sv
