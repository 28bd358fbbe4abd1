TESTS += regs

test-regs:
	$(call sim_test,regs,dv/regs/tb_regs.f,tb_regs,)

