+incdir+rtl/include
+define+PUD_SMALL
rtl/common/pud_ram_1r1w.v
rtl/common/pud_fifo.v
rtl/common/pud_skid.v
rtl/frontend/pud_fe_divider.v
rtl/frontend/pud_fe_lifting.v
rtl/frontend/pud_fe_uci.v
rtl/frontend/pud_fe_fetch.v
rtl/frontend/pud_fe_chain.v
rtl/frontend/pud_fe_calc.v
rtl/frontend/pud_fe_srec_out.v
rtl/frontend/pud_fe_hblk_out.v
rtl/frontend/pud_fe_iter_rom.v
rtl/frontend/pud_fe_ecmd_out.v
rtl/frontend/pud_fe_region.v
rtl/frontend/pud_fe_resume.v
rtl/frontend/pud_frontend.v
rtl/regs/pud_regs_fifo.v
rtl/regs/pud_regs_comp.v
rtl/regs/pud_regs.v
rtl/ingest/pud_gold_jump.v
rtl/ingest/pud_ingest_plan.v
rtl/ingest/pud_ingest.v
rtl/ingest/pud_uci_pick.v
rtl/ingest/pud_uci_beat.v
rtl/ingest/pud_uci_lanes.v
rtl/ingest/pud_uci_class.v
rtl/ingest/pud_uci_pack.v
rtl/ingest/pud_uci_route.v
rtl/ingest/pud_uci_demux.v
rtl/uci_rr/pud_uci_rr_sum.v
rtl/uci_rr/pud_uci_rr_fold.v
rtl/uci_rr/pud_uci_rr_tri.v
rtl/uci_rr/pud_uci_rr_flush.v
rtl/uci_rr/pud_uci_rr_seg.v
rtl/uci_rr/pud_uci_rr.v
rtl/ulsch_rr/pud_ulsch_rr_tbuf.v
rtl/ulsch_rr/pud_ulsch_rr_drain.v
rtl/ulsch_rr/pud_ulsch_rr_cbuf.v
rtl/ulsch_rr/pud_ulsch_rr.v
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
rtl/sched/pud_soft_out.v
rtl/sched/pud_cb_decide.v
rtl/sched/pud_cb_sched.v
rtl/engine/pud_bg_entry_rom.v
rtl/engine/pud_bg_layer_rom.v
rtl/engine/pud_crc_rom.v
rtl/engine/pud_shift.v
rtl/engine/pud_ldpc_rem.v
rtl/engine/pud_ldpc_chbuf.v
rtl/engine/pud_ldpc_crc.v
rtl/engine/pud_ldpc_out.v
rtl/engine/pud_ldpc_read.v
rtl/engine/pud_ldpc_cnu.v
rtl/engine/pud_ldpc_write.v
rtl/engine/pud_ldpc_gov.v
rtl/engine/pud_ldpc_stop.v
rtl/engine/pud_ldpc_pack.v
rtl/engine/pud_ldpc_soft.v
rtl/engine/pud_ldpc_engine.v
rtl/crc_deseg/pud_crc_deseg_crc.v
rtl/crc_deseg/pud_crc_deseg_pack.v
rtl/crc_deseg/pud_crc_deseg_ctx.v
rtl/crc_deseg/pud_crc_deseg.v
rtl/top/pud_top.v
