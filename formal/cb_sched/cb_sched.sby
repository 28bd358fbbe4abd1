[tasks]
prove
weak

[options]
prove: mode prove
weak: mode bmc
weak: depth 20
weak: expect fail

[engines]
prove: abc pdr
weak: smtbmc yices

[script]
prove: read_slang -I. pud_fifo.v pud_skid.v pud_cb_sched.v cb_sched_formal.sv --top cb_sched_formal
weak: read_slang -I. -DCB_SCHED_WEAK_BOUND pud_fifo.v pud_skid.v pud_cb_sched.v cb_sched_formal.sv --top cb_sched_formal
prep -top cb_sched_formal

[files]
../../rtl/include/pud_defs.vh
../../rtl/common/pud_fifo.v
../../rtl/common/pud_skid.v
../../rtl/sched/pud_cb_sched.v
cb_sched_formal.sv
