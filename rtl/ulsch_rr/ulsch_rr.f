rtl/ulsch_rr/pud_ulsch_rr_tbuf.v
rtl/ulsch_rr/pud_ulsch_rr_drain.v
rtl/ulsch_rr/pud_ulsch_rr_cbuf.v
rtl/ulsch_rr/pud_ulsch_rr.v
