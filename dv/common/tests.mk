TESTS += common

test-common:
	$(call sim_test,common,dv/common/tb_common.f,tb_common,)
