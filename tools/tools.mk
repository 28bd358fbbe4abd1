# Simulator, synthesis, router and equivalence commands
SIM := poppy sim
SYN := gatesyn
SYN_THREADS ?= 4
PNR_EXE := $(or $(shell command -v laypnr),laypnr)

MACRO_MODELS := $(wildcard dv/models/*.v)
SYN_OURS := $(foreach m,$(MACRO_MODELS),--ours $(m))

# Every test of a bench loads that bench's build from the cache after the
# first has compiled it. SIM_THREADS caps the simulator's threads, which
# otherwise take every core, for runs that go side by side.
SIM_THREADS ?=
SIM_CACHE = $(abspath $(BUILD_DIR))/sim/cache
SIM_RUN = $(SIM) --cache $(SIM_CACHE) $(if $(SIM_THREADS),--threads $(SIM_THREADS) --build-threads $(SIM_THREADS))

# $(1) test name, $(2) file list, $(3) top module, $(4) extra options
define sim_test
	@mkdir -p $(BUILD_DIR)/sim/$(1)
	cd $(BUILD_DIR)/sim/$(1) && $(SIM_RUN) -F $(CURDIR)/$(2) --top $(3) --timescale 1ns/1ps --seed $(SEED) $(4) +build=$(BUILD) > sim.log 2>&1; \
	  status=$$?; tail -n 5 sim.log; exit $$status
endef

# Design read for unintended latches, loops and undriven or multiply driven nets
define elab_build
	@mkdir -p $(BUILD_DIR)/elab
	$(SYN) lint --top pud_top --rules chip --no-latches $(SYN_OURS) -f rtl/pud_$(1).f \
	  > $(BUILD_DIR)/elab/$(1).log 2>&1; status=$$?; tail -n 3 $(BUILD_DIR)/elab/$(1).log; exit $$status
endef

# Slow-corner synthesis of a top from a file list: $(1) top, $(2) file list, $(3) output folder
define synth_run
	@mkdir -p $(3)
	SYN_THREADS=$(SYN_THREADS) $(SYN) tools/synth.tcl $(1) $(2) $(3) > $(3)/synth.log 2>&1; status=$$?; \
	  grep -E '^(Note: \[FLOW-04[06]\]|ERROR)' $(3)/synth.log; cat $(3)/timing.rpt 2>/dev/null; \
	  grep -A 2 '^worst reset path' $(3)/synth.log || status=1; grep '^Path from rst_n' $(3)/synth.log; \
	  grep -q '^reset probe' $(3)/synth.log || status=1; sed -n '/^reset probe/,$$p' $(3)/synth.log | grep '^Endpoint'; \
	  exit $$status
endef

# The same run from a random register state in one module: $(5) module, $(6) seed of the state
define sim_test_random
	@mkdir -p $(BUILD_DIR)/sim/$(1)
	cd $(BUILD_DIR)/sim/$(1) && $(SIM_RUN) -F $(CURDIR)/$(2) --top $(3) --timescale 1ns/1ps --seed $(SEED) \
	  --two-state=random:$(6) --two-state-module $(5) $(4) +build=$(BUILD) > sim.log 2>&1; \
	  status=$$?; tail -n 5 sim.log; exit $$status
endef

# Options that start one module from a random register state: $(1) module
sim_random_init = --two-state=random:$(SEED) --two-state-module $(1)

# Test on a synthesized netlist from unknown values, with the kit's cell models and no timing:
# $(1) test name, $(2) file list, $(3) top, $(4) netlist, $(5) extra options
GATE_CELL_MODELS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_SIM_THREADS ?= 2
define gate_sim_test
	@mkdir -p $(BUILD_DIR)/gates/$(1)
	cd $(BUILD_DIR)/gates/$(1) && $(SIM) -F $(abspath $(2)) $(abspath $(4)) --top $(3) --timescale 1ns/1ps --seed $(SEED) \
	  -nospecify --threads $(GATE_SIM_THREADS) --build-threads $(GATE_SIM_THREADS) \
	  $(addprefix -v ,$(wildcard $(GATE_CELL_MODELS)/*RVT*.v) $(GATE_CELL_MODELS)/empty.v) $(5) +build=$(BUILD) \
	  > sim.log 2>&1; status=$$?; tail -n 5 sim.log; exit $$status
endef
