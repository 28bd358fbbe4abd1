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
KNOWN_ISSUE_TESTS :=
FORMAL_JOBS :=
MODEL_JOBS :=
MUTANT_UNITS := ulsch_rr crc_deseg frontend sched regs engine harq ingest uci_rr common

include tools/tools.mk
include $(sort $(wildcard dv/*/tests.mk))
include tools/pnr.mk

.PHONY: all ci lint elab test ber formal model coverage mutants synth pnr clean

all: lint elab test

# Each test area adds names to TESTS and a rule test-NAME that exits non-zero
# on failure. Tests run side by side, each logging to its own file.
TEST_JOBS ?= $(shell nproc)

# With VEC=DIR, test runs the top-level testbench on that vector folder alone
test:
ifneq ($(VEC),)
	@$(MAKE) --no-print-directory test-top_vec
else
	@mkdir -p $(BUILD_DIR)/test
	@rm -f $(BUILD_DIR)/test/*.result
	@$(MAKE) --no-print-directory $(TEST_PREP) > $(BUILD_DIR)/test/prep.out 2>&1 || { cat $(BUILD_DIR)/test/prep.out; exit 1; }
	@echo $(TESTS) | tr ' ' '\n' | xargs -P $(TEST_JOBS) -I{} sh -c \
	  '$(MAKE) --no-print-directory BUILD=$(BUILD) SEED=$(SEED) test-{} > $(BUILD_DIR)/test/{}.out 2>&1; \
	   echo $$? > $(BUILD_DIR)/test/{}.result'
	@pass=0; fail=0; known=0; \
	for t in $(TESTS); do \
	  status=$$(cat $(BUILD_DIR)/test/$$t.result 2>/dev/null || echo 1); \
	  if [ "$$status" = 0 ]; then \
	    pass=$$((pass + 1)); echo "PASS $$t"; \
	  elif echo " $(KNOWN_ISSUE_TESTS) " | grep -q " $$t "; then \
	    known=$$((known + 1)); echo "KNOWN $$t (listed in doc/verification.rst)"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL $$t"; tail -n 20 $(BUILD_DIR)/test/$$t.out; \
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

# CI runs every check, counts each one, and ends with the totals of all of them
CI_CHECKS := lint elab formal mutants
CI_BUILDS := large small

ci:
	@mkdir -p $(BUILD_DIR)
	@pass=0; fail=0; \
	for c in $(CI_CHECKS); do \
	  if $(MAKE) --no-print-directory $$c > $(BUILD_DIR)/ci-$$c.log 2>&1; then \
	    pass=$$((pass + 1)); echo "PASS $$c"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL $$c"; tail -n 30 $(BUILD_DIR)/ci-$$c.log; \
	  fi; \
	done; \
	for b in $(CI_BUILDS); do \
	  $(MAKE) --no-print-directory test BUILD=$$b BUILD_DIR=$(BUILD_DIR)/ci-$$b SEED=$(SEED) | tee $(BUILD_DIR)/ci-test-$$b.log; \
	  tp=$$(tail -n 1 $(BUILD_DIR)/ci-test-$$b.log | sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed$$/\1/p'); \
	  tf=$$(tail -n 1 $(BUILD_DIR)/ci-test-$$b.log | sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed$$/\2/p'); \
	  if [ -z "$$tp" ]; then tp=0; tf=1; fi; \
	  pass=$$((pass + tp)); fail=$$((fail + tf)); \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# Each proof area adds a name to FORMAL_JOBS and a rule formal-NAME
formal:
	@if [ -z "$(strip $(FORMAL_JOBS))" ]; then echo "no proofs registered"; exit 1; fi
	@fail=0; for j in $(FORMAL_JOBS); do \
	  if $(MAKE) --no-print-directory formal-$$j; then echo "PROVED $$j"; else echo "FAILED $$j"; fail=1; fi; \
	done; exit $$fail

# One-line faults of the units whose own tests pass, each on a copy of the tree
mutants:
	@if [ -z "$(strip $(MUTANT_UNITS))" ]; then echo "no mutant units registered"; exit 1; fi
	$(PYTHON) dv/mutants/run.py --only $(MUTANT_UNITS) --jobs $(shell nproc)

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

ber:
	$(PYTHON) model/ber.py --bg $(BG) --zc $(ZC) --seed $(SEED) --jobs $(BER_JOBS)

clean:
	rm -rf $(BUILD_DIR)
