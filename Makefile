# Obihiro-PUSCH build and test entry points
BUILD ?= large
SEED ?= 7
BG ?= 2
ZC ?= 52
BUILD_DIR ?= build

RTL_F := rtl/pud_$(BUILD).f
PYTHON ?= python3

TESTS :=
TEST_PREP :=
BUILD_DEPENDENT_TESTS :=
KNOWN_MISSES :=
FORMAL_JOBS :=
FORMAL_KNOWN_ISSUES :=
MODEL_JOBS :=
MUTANT_UNITS := ulsch_rr crc_deseg frontend sched regs engine harq ingest uci_rr common

include tools/tools.mk
include $(sort $(wildcard dv/*/tests.mk))
include tools/pnr.mk
include formal/equiv/equiv.mk

.PHONY: all ci lint elab test ber ber-harq formal model coverage mutants synth pnr clean

all: lint elab test

# Each test area adds names to TESTS and a rule test-NAME that exits non-zero
# on failure. Tests run side by side, each logging to its own file, with one
# simulator thread each unless SIM_THREADS says otherwise. The longest tests
# start first, so that the last ones to finish are short. The short tests
# top_random_s1 and top_throughput start early too, so that coverage can
# start its top-level runs on their vectors early.
TEST_JOBS ?= $(shell nproc)
TEST_LONGEST := top_preempt top_preempt_p3 top_preempt_pin top_random_s1 top_throughput top_preempt_p1 \
  top_governor top_random_urgent_s2 model top_random_urgent_axi_s2 top_preempt_part1 top_preempt_gov \
  top_preempt_ring_full top_random_urgent_axi_s1 top_random_urgent_s1 top_preempt_harq4 top_preempt_backlog \
  top_random_gov_s2 top_random_s3 top_random_s6 top_random_s2 top_random_gov_s1 top_random_err_s2 \
  top_random_err_s1 top_stall_tb top_stall_csi2 top_same_process

# Only the top-level tests and those in BUILD_DEPENDENT_TESTS depend on
# BUILD. The other unit tests run the same RTL the same way on either build,
# so with TEST_BUILD_ONLY=1 test runs only the first kind.
TEST_LIST = $(if $(TEST_BUILD_ONLY),$(filter top_% $(BUILD_DEPENDENT_TESTS),$(TESTS)),$(TESTS))
TEST_ORDER = $(foreach test,$(TEST_LONGEST),$(filter $(test),$(TEST_LIST))) $(filter-out $(TEST_LONGEST),$(TEST_LIST))

# With VEC=DIR, test runs the top-level testbench on that vector folder alone
test:
ifneq ($(VEC),)
	@$(MAKE) --no-print-directory test-top_vec
else
	@mkdir -p $(BUILD_DIR)/test
	@rm -f $(BUILD_DIR)/test/*.result
	@$(MAKE) --no-print-directory -j$(TEST_JOBS) $(TEST_PREP) > $(BUILD_DIR)/test/prep.out 2>&1 || { cat $(BUILD_DIR)/test/prep.out; exit 1; }
	@echo $(TEST_ORDER) | tr ' ' '\n' | xargs -P $(TEST_JOBS) -I{} sh -c \
	  'start=$$(date +%s); \
	   $(MAKE) --no-print-directory BUILD=$(BUILD) SEED=$(SEED) SIM_THREADS=$(or $(SIM_THREADS),1) test-{} \
	     > $(BUILD_DIR)/test/{}.out 2>&1; \
	   echo $$? > $(BUILD_DIR)/test/{}.result; echo $$(( $$(date +%s) - start )) > $(BUILD_DIR)/test/{}.seconds'
	@pass=0; fail=0; known=0; \
	for t in $(TEST_LIST); do \
	  status=$$(cat $(BUILD_DIR)/test/$$t.result 2>/dev/null || echo 1); \
	  seconds="($$(cat $(BUILD_DIR)/test/$$t.seconds 2>/dev/null) s)"; \
	  miss=$$(grep -h '^KNOWN MISS ' $(BUILD_DIR)/sim/$$t/sim.log 2>/dev/null | head -n 1); \
	  if [ "$$status" = 0 ] && [ -z "$$miss" ]; then \
	    pass=$$((pass + 1)); echo "PASS $$t $$seconds"; \
	  elif [ "$$status" = 0 ] && echo " $(KNOWN_MISSES) " | grep -q " $$t:"; then \
	    known=$$((known + 1)); echo "KNOWN $$t $$seconds $$miss (listed in doc/verification.rst)"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL $$t $$seconds"; tail -n 20 $(BUILD_DIR)/test/$$t.out; \
	  fi; \
	done; \
	echo "known issues: $$known"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
endif

# Lint both shipped builds; waivers and their reasons are in rtl/lint.vlt
LINT_BUILDS := large small
VERILATOR_LINT := verilator --lint-only -Wall --timing rtl/lint.vlt

lint:
	@for b in $(LINT_BUILDS); do \
	  echo "lint $$b"; \
	  $(VERILATOR_LINT) -f rtl/pud_$$b.f $(MACRO_MODELS) --top-module pud_top || exit 1; \
	  slang --quiet -f rtl/pud_$$b.f $(MACRO_MODELS) --top pud_top || exit 1; \
	done

elab:
	$(call elab_build,large)
	$(call elab_build,small)

# CI runs its checks side by side, each with a share of one job budget and a
# log of its own under $(CI_DIR). Every test counts as a check of its own, and
# the closing line totals all of them. The small build runs only the tests
# that depend on the build, and the two builds share their model runs.
# Coverage compiles its models while the large build's tests run, and runs
# each bench once the test that writes its vectors has passed.
CI_CHECKS := lint elab formal mutants coverage
CI_BUILDS := large small
CI_JOBS ?= $(shell nproc)
CI_SHARE := $(shell n=$$(( $(CI_JOBS) / 4 )); [ $$n -ge 1 ] && echo $$n || echo 1)
CI_SHARE_MORE := $(shell echo $$(( $(CI_SHARE) + 1 )))
CI_DIR := $(BUILD_DIR)/ci

# Every check starts at once, also below eight jobs, since each keeps to its
# own share of the budget (coverage has two targets)
CI_TARGET_COUNT := $(words ci-coverage-build $(CI_CHECKS) $(CI_BUILDS))

ci:
	@rm -rf $(CI_DIR)
	@mkdir -p $(CI_DIR)
	@$(MAKE) --no-print-directory -j$(CI_TARGET_COUNT) $(addprefix ci-,$(CI_CHECKS)) $(addprefix ci-test-,$(CI_BUILDS))
	@pass=0; fail=0; \
	for c in $(CI_CHECKS); do \
	  if [ "$$(cat $(CI_DIR)/$$c.status 2>/dev/null)" = 0 ]; then \
	    pass=$$((pass + 1)); echo "PASS $$c ($$(cat $(CI_DIR)/$$c.seconds) s)"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL $$c"; tail -n 30 $(CI_DIR)/$$c.log; \
	  fi; \
	done; \
	for b in $(CI_BUILDS); do \
	  grep -E '^(PASS|FAIL|KNOWN) ' $(CI_DIR)/test-$$b.log | sed "s/^\([A-Z]*\) /\1 $$b /"; \
	  last=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(CI_DIR)/test-$$b.log | tail -n 1); \
	  tp=$$(echo "$$last" | sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed$$/\1/p'); \
	  tf=$$(echo "$$last" | sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed$$/\2/p'); \
	  if [ -z "$$tp" ]; then echo "FAIL test $$b: no closing count"; tp=0; tf=1; fi; \
	  echo "tests of the $$b build: $$(cat $(CI_DIR)/test-$$b.seconds 2>/dev/null) s"; \
	  pass=$$((pass + tp)); fail=$$((fail + tf)); \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

.PHONY: $(addprefix ci-,$(CI_CHECKS)) $(addprefix ci-test-,$(CI_BUILDS)) ci-coverage-build

# $(1) check name, $(2) command; the status file is what the closing count reads
ci_run = start=$$(date +%s); { $(2); } > $(CI_DIR)/$(1).log 2>&1; echo $$? > $(CI_DIR)/$(1).status; \
  echo $$(( $$(date +%s) - start )) > $(CI_DIR)/$(1).seconds

# The longest proof sets the floor of a CI run, so the proofs keep the
# normal priority and every other check runs at a lower one. Those checks
# then fill the cores that the proofs leave, instead of slowing them down.
CI_NICE := nice -n 10

ci-lint ci-elab:
	@$(call ci_run,$(@:ci-%=%),$(CI_NICE) $(MAKE) --no-print-directory $(@:ci-%=%))

ci-formal:
	@$(call ci_run,formal,$(MAKE) --no-print-directory formal FORMAL_AT_ONCE=$(CI_SHARE_MORE))

ci-mutants:
	@$(call ci_run,mutants,$(CI_NICE) $(MAKE) --no-print-directory mutants MUTANT_JOBS=$(CI_SHARE) SIM_THREADS=1)

CI_TEST_OPTS_large := TEST_JOBS=$(CI_SHARE_MORE)
CI_TEST_OPTS_small := TEST_JOBS=$(CI_SHARE) TEST_BUILD_ONLY=1

$(addprefix ci-test-,$(CI_BUILDS)): ci-test-%:
	@$(call ci_run,test-$*,$(CI_NICE) $(MAKE) --no-print-directory test BUILD=$* BUILD_DIR=$(CI_DIR)/$* SEED=$(SEED) \
	  SIM_THREADS=1 MODEL_CACHE=$(CI_DIR)/model-cache $(CI_TEST_OPTS_$*))

ci-coverage-build:
	@$(call ci_run,coverage-build,$(CI_NICE) $(PYTHON) dv/coverage/run.py --stage build --build-dir $(CI_DIR)/large \
	  --seed $(SEED) --jobs $(CI_SHARE) --build-jobs $(CI_SHARE))

# Coverage's runs are the last check to end, after every test and proof, so
# they take half the budget rather than a quarter, to leave no core idle then
CI_COVERAGE_RUNS := $(shell n=$$(( $(CI_JOBS) / 2 )); [ $$n -ge 1 ] && echo $$n || echo 1)

ci-coverage: ci-coverage-build
	@$(call ci_run,coverage,cat $(CI_DIR)/coverage-build.log $(CI_DIR)/coverage-build.seconds && \
	  $(CI_NICE) $(PYTHON) dv/coverage/run.py --stage run --tests-done --wait-for $(CI_DIR)/test-large.status \
	  --build-dir $(CI_DIR)/large --seed $(SEED) --jobs $(CI_COVERAGE_RUNS) --build-jobs $(CI_SHARE))

# Each proof area adds a name to FORMAL_JOBS and a rule formal-NAME. The
# longest runs start first, so that side by side they finish near one another.
FORMAL_AT_ONCE ?= 1
FORMAL_LONGEST := harq_quiesce uci_demux harq engine_bound cb_sched engine_gov
FORMAL_ORDER = $(foreach job,$(FORMAL_LONGEST),$(filter $(job),$(FORMAL_JOBS))) $(filter-out $(FORMAL_LONGEST),$(FORMAL_JOBS))

formal:
	@if [ -z "$(strip $(FORMAL_JOBS))" ]; then echo "no proofs registered"; exit 1; fi
	@mkdir -p $(BUILD_DIR)/formal
	@echo $(FORMAL_ORDER) | tr ' ' '\n' | xargs -P $(FORMAL_AT_ONCE) -I{} sh -c \
	  'start=$$(date +%s); $(MAKE) --no-print-directory formal-{} > $(BUILD_DIR)/formal/{}.out 2>&1; \
	   echo $$? > $(BUILD_DIR)/formal/{}.result; echo $$(( $$(date +%s) - start )) > $(BUILD_DIR)/formal/{}.seconds'
	@fail=0; for j in $(FORMAL_JOBS); do \
	  cat $(BUILD_DIR)/formal/$$j.out; \
	  seconds="($$(cat $(BUILD_DIR)/formal/$$j.seconds 2>/dev/null) s)"; \
	  if [ "$$(cat $(BUILD_DIR)/formal/$$j.result 2>/dev/null)" = 0 ]; then echo "PROVED $$j $$seconds"; \
	  elif echo " $(FORMAL_KNOWN_ISSUES) " | grep -q " $$j "; then echo "KNOWN $$j $$seconds (listed in doc/verification.rst)"; \
	  else echo "FAILED $$j $$seconds"; fail=1; fi; \
	done; exit $$fail

# One-line faults of the units whose own tests pass, each on a copy of the tree
MUTANT_JOBS ?= $(shell nproc)

mutants:
	@if [ -z "$(strip $(MUTANT_UNITS))" ]; then echo "no mutant units registered"; exit 1; fi
	$(PYTHON) dv/mutants/run.py --only $(MUTANT_UNITS) --jobs $(MUTANT_JOBS)

# Full-size synthesis of one build, or of one unit with SYNTH_TOP and SYNTH_F
SYNTH_TOP ?= pud_top
SYNTH_F ?= $(RTL_F)

synth:
	$(call synth_run,$(SYNTH_TOP),$(SYNTH_F),$(BUILD_DIR)/synth/$(SYNTH_TOP)-$(BUILD))

# Murphi models run outside CI
model:
	@if [ -z "$(strip $(MODEL_JOBS))" ]; then echo "no models registered"; exit 1; fi
	@fail=0; for j in $(MODEL_JOBS); do $(MAKE) --no-print-directory model-$$j || fail=1; done; exit $$fail

# Fixed-point BLER against the floating-point layered decoder
BER_JOBS ?= $(shell nproc)

# BLOCKS and REFINE shorten a trial run; the loss is measured at the defaults
ber:
	$(PYTHON) model/ber.py --bg $(BG) --zc $(ZC) --seed $(SEED) --jobs $(BER_JOBS) \
	  $(if $(BLOCKS),--blocks $(BLOCKS)) $(if $(REFINE),--refine $(REFINE))

# Loss of 4-bit against 8-bit HARQ storage after combining rv 0 and rv 2;
# TABLES runs candidate level sets of model/pudmodel/harq4.py instead
ber-harq:
	$(PYTHON) model/ber.py --harq --bg $(BG) --zc $(ZC) --seed $(SEED) --jobs $(BER_JOBS) \
	  $(if $(BLOCKS),--blocks $(BLOCKS)) $(if $(REFINE),--refine $(REFINE)) $(if $(TABLES),--tables $(TABLES))

clean:
	rm -rf $(BUILD_DIR)
