[tasks]
prove
weak
governed
governed_weak
preempt
preempt_weak

[options]
prove: mode prove
weak: mode bmc
weak: depth 20
weak: expect fail
governed: mode bmc
governed: depth 24
governed_weak: mode bmc
governed_weak: depth 20
governed_weak: expect fail
preempt: mode prove
preempt_weak: mode bmc
preempt_weak: depth 20
preempt_weak: expect fail

[engines]
prove: abc pdr
weak: smtbmc yices
governed: abc bmc3
governed_weak: smtbmc yices
preempt: abc pdr
preempt_weak: smtbmc yices

[script]
prove: read_slang -I. pud_fifo.v pud_skid.v pud_soft_out.v pud_cb_decide.v pud_cb_sched.v cb_sched_formal.sv --top cb_sched_formal
weak: read_slang -I. -DCB_SCHED_WEAK_BOUND pud_fifo.v pud_skid.v pud_soft_out.v pud_cb_decide.v pud_cb_sched.v cb_sched_formal.sv --top cb_sched_formal
governed: read_slang -I. -DCB_SCHED_GOVERNED pud_fifo.v pud_skid.v pud_soft_out.v pud_cb_decide.v pud_cb_sched.v cb_sched_formal.sv --top cb_sched_formal
governed_weak: read_slang -I. -DCB_SCHED_GOVERNED -DCB_SCHED_WEAK_BOUND pud_fifo.v pud_skid.v pud_soft_out.v pud_cb_decide.v pud_cb_sched.v cb_sched_formal.sv --top cb_sched_formal
preempt: read_slang -I. -DCB_SCHED_PREEMPT pud_fifo.v pud_skid.v pud_soft_out.v pud_cb_decide.v pud_cb_sched.v cb_sched_formal.sv --top cb_sched_formal
preempt_weak: read_slang -I. -DCB_SCHED_PREEMPT -DCB_SCHED_WEAK_BOUND pud_fifo.v pud_skid.v pud_soft_out.v pud_cb_decide.v pud_cb_sched.v cb_sched_formal.sv --top cb_sched_formal
prep -top cb_sched_formal

[files]
../../rtl/include/pud_defs.vh
../../rtl/common/pud_fifo.v
../../rtl/common/pud_skid.v
../../rtl/sched/pud_soft_out.v
../../rtl/sched/pud_cb_decide.v
../../rtl/sched/pud_cb_sched.v
cb_sched_formal.sv
