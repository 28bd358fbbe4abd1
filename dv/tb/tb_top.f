+incdir+rtl/include
+incdir+dv/tb
dv/models/fakeram7_256x256.v
dv/models/fakeram7_64x256.v
dv/models/fakeregfile_128x64.v
dv/models/fakeregfile_32x46.v
dv/models/fakeregfile_64x64.v
dv/checkers/pud_cb_sched_chk.sv
dv/checkers/pud_soft_chk.sv
dv/checkers/pud_crc_deseg_chk.sv
dv/checkers/pud_engine_chk.sv
dv/checkers/pud_engine_soft_chk.sv
dv/checkers/pud_engine_stop_chk.sv
dv/checkers/pud_engine_gov_chk.sv
dv/checkers/pud_ldpc_stop_chk.sv
dv/checkers/pud_fifo_chk.sv
dv/checkers/pud_frontend_chk.sv
dv/checkers/pud_harq_chk.sv
dv/checkers/pud_harq_wr_chk.sv
dv/checkers/pud_ingest_chk.sv
dv/checkers/pud_room_chk.sv
dv/checkers/pud_regs_chk.sv
dv/checkers/pud_shift_chk.sv
dv/checkers/pud_stream_chk.sv
dv/checkers/pud_uci_demux_chk.sv
dv/checkers/pud_uci_rr_chk.sv
dv/checkers/pud_ulsch_rr_chk.sv
dv/checkers/pud_common_bind.sv
dv/checkers/pud_engine_bind.sv
dv/checkers/pud_engine_soft_bind.sv
dv/checkers/pud_engine_stop_bind.sv
dv/checkers/pud_harq_wr_bind.sv
dv/checkers/pud_harq_copy_chk.sv
dv/checkers/pud_harq_park_chk.sv
dv/checkers/pud_ingest_bind.sv
dv/checkers/pud_uci_rr_bind.sv
dv/common/pud_axi_mem.sv
dv/tb/tb_axis_sink.sv
dv/tb/tb_llr_source.sv
dv/tb/tb_top.sv
