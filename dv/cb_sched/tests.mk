TESTS += cb_sched_e1 cb_sched_e2
FORMAL_JOBS += cb_sched

test-cb_sched_e1:
	$(call sim_test,cb_sched_e1,dv/cb_sched/tb_cb_sched.f,tb_cb_sched_e1,)

test-cb_sched_e2:
	$(call sim_test,cb_sched_e2,dv/cb_sched/tb_cb_sched.f,tb_cb_sched_e2,)

# The proof is unbounded (property-directed reachability). A second run with the
# bound cut to 2 must find a counterexample within 20 steps, to show the
# properties are not vacuous. A third run lets any command be governed, with
# free start estimates, and is bounded at 24 steps, and a fourth cuts its bound
# to 2 and must fail.
formal-cb_sched:
	@mkdir -p $(BUILD_DIR)/formal
	cd formal/cb_sched && sby -f -d $(abspath $(BUILD_DIR))/formal/cb_sched_prove cb_sched.sby prove > /dev/null
	@grep -q "DONE (PASS" $(BUILD_DIR)/formal/cb_sched_prove/logfile.txt
	cd formal/cb_sched && sby -f -d $(abspath $(BUILD_DIR))/formal/cb_sched_weak cb_sched.sby weak > /dev/null
	@grep -q "DONE (FAIL, rc=0)" $(BUILD_DIR)/formal/cb_sched_weak/logfile.txt
	cd formal/cb_sched && sby -f -d $(abspath $(BUILD_DIR))/formal/cb_sched_governed cb_sched.sby governed > /dev/null
	@grep -q "DONE (PASS" $(BUILD_DIR)/formal/cb_sched_governed/logfile.txt
	cd formal/cb_sched && sby -f -d $(abspath $(BUILD_DIR))/formal/cb_sched_governed_weak cb_sched.sby governed_weak > /dev/null
	@grep -q "DONE (FAIL, rc=0)" $(BUILD_DIR)/formal/cb_sched_governed_weak/logfile.txt
