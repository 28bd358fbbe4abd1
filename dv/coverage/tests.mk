# Line and branch coverage of the RTL over the benches of dv/coverage/benches.tsv
COVERAGE_JOBS ?= 4

coverage:
	$(PYTHON) dv/coverage/run.py --build-dir $(BUILD_DIR) --seed $(SEED) --jobs $(COVERAGE_JOBS)
