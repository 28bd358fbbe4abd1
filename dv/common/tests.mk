TESTS += common

test-common:
	$(call sim_test,common,dv/common/tb_common.f,tb_common,)

# The same primitives from register states that only a power-up without reset
# gives, so their bound checkers, which start at reset, are left out
TESTS += common_power

test-common_power:
	$(call sim_test,common_power,dv/common/tb_common_power.f,tb_common_power,)
