[tasks]
prove
quiesce
collision
park

[options]
prove: mode bmc
prove: depth 20
quiesce: mode bmc
quiesce: depth 20
collision: mode bmc
collision: depth 20
collision: expect fail
park: mode bmc
park: depth 16

[engines]
prove: abc bmc3
quiesce: abc bmc3
collision: abc bmc3
park: abc bmc3

[script]
prove: read_slang -D PUD_FORMAL -I rtl/include --top harq_formal pud_ram_1r1w.v pud_fifo.v pud_skid.v pud_harq_lineq.v pud_harq_hazard.v pud_harq_rd.v pud_harq_rob.v pud_harq_cmb.v pud_harq_wr.v pud_harq_resume.v pud_harq_pin.v pud_harq_jobs.v pud_harq.v harq_formal.sv
collision: read_slang -D PUD_FORMAL -D HARQ_COLLISION -I rtl/include --top harq_formal pud_ram_1r1w.v pud_fifo.v pud_skid.v pud_harq_lineq.v pud_harq_hazard.v pud_harq_rd.v pud_harq_rob.v pud_harq_cmb.v pud_harq_wr.v pud_harq_resume.v pud_harq_pin.v pud_harq_jobs.v pud_harq.v harq_formal.sv
quiesce: read_slang -D PUD_FORMAL -D HARQ_QUIESCE_FREE -I rtl/include --top harq_formal pud_ram_1r1w.v pud_fifo.v pud_skid.v pud_harq_lineq.v pud_harq_hazard.v pud_harq_rd.v pud_harq_rob.v pud_harq_cmb.v pud_harq_wr.v pud_harq_resume.v pud_harq_pin.v pud_harq_jobs.v pud_harq.v harq_formal.sv
park: read_slang -D PUD_FORMAL -I rtl/include --top harq_park_formal pud_ram_1r1w.v pud_fifo.v pud_skid.v pud_harq_lineq.v pud_harq_hazard.v pud_harq_rd.v pud_harq_rob.v pud_harq_cmb.v pud_harq_wr.v pud_harq_resume.v pud_harq_pin.v pud_harq_jobs.v pud_harq.v harq_park_formal.sv
~park: prep -top harq_formal
park: prep -top harq_park_formal

[files]
rtl/include/pud_defs.vh
rtl/common/pud_ram_1r1w.v
rtl/common/pud_fifo.v
rtl/common/pud_skid.v
rtl/harq/pud_harq_lineq.v
rtl/harq/pud_harq_hazard.v
rtl/harq/pud_harq_rd.v
rtl/harq/pud_harq_rob.v
rtl/harq/pud_harq_cmb.v
rtl/harq/pud_harq_wr.v
rtl/harq/pud_harq_resume.v
rtl/harq/pud_harq_pin.v
rtl/harq/pud_harq_jobs.v
rtl/harq/pud_harq.v
formal/harq/harq_formal.sv
formal/harq/harq_park_formal.sv
