rtl/sched/pud_cb_sched.v
