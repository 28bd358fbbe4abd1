+incdir+rtl/include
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
