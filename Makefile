# Obihiro-PUSCH build and test entry points
BUILD ?= large
SEED ?= 7
BG ?= 2
ZC ?= 52
BUILD_DIR ?= build

RTL_F := rtl/pud_$(BUILD).f
PYTHON ?= python3

TESTS :=
KNOWN_ISSUE_TESTS :=
FORMAL_JOBS :=

include tools/tools.mk
include $(sort $(wildcard dv/*/tests.mk))

.PHONY: all lint elab test ber formal model coverage mutants synth pnr clean

all: lint elab test

# Each test area adds names to TESTS and a rule test-NAME that exits non-zero on failure
test:
	@mkdir -p $(BUILD_DIR)/test
	@pass=0; fail=0; known=0; \
	for t in $(TESTS); do \
	  if $(MAKE) --no-print-directory test-$$t > $(BUILD_DIR)/test/$$t.out 2>&1; then \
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

clean:
	rm -rf $(BUILD_DIR)
