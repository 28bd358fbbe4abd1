# Top-level runs on the synthesized netlist of a build, outside CI
GATES_DIR := $(BUILD_DIR)/gates
GATES_NETLIST := $(BUILD_DIR)/synth/pud_top-$(BUILD)/pud_top.v
GATES_RTL := $(filter rtl/%,$(shell cat $(RTL_F)))

# The netlist is made again when the build's RTL changes
$(GATES_NETLIST): $(RTL_F) $(GATES_RTL) rtl/include/pud_defs.vh
	$(MAKE) --no-print-directory synth BUILD=$(BUILD) SYNTH_TOP=pud_top SYNTH_F=$(RTL_F)

# File lists with absolute paths, the build's defines and every macro model
$(GATES_DIR)/%_$(BUILD).f: dv/gates/%.f $(RTL_F) $(MACRO_MODELS)
	@mkdir -p $(dir $@)
	{ grep '^+define' $(RTL_F); sed -e 's#^+incdir+\([^/]\)#+incdir+$(CURDIR)/\1#' -e '/^[+-]/!s#^\([^/]\)#$(CURDIR)/\1#' $<; \
	  for model in $(MACRO_MODELS); do echo $(CURDIR)/$$model; done; } > $@

# Every run must end with the known-output checker's count of checked cycles
gates_checked = grep -Eq '^known-output check: [1-9][0-9]* cycles in reset, [1-9][0-9]* cycles after reset' \
  $(GATES_DIR)/$(1)/sim.log || { echo "FAIL: the known-output checker did not run"; exit 1; }

.PHONY: gates gates-top_smoke gates-top_reset

gates: gates-top_reset gates-top_smoke

# The smoke job of the top-level tests, bit for bit against the model
gates-top_smoke: $(GATES_NETLIST) $(GATES_DIR)/tb_top_gates_$(BUILD).f
	@mkdir -p $(GATES_DIR)/top_smoke
	$(PYTHON) model/pusch.py $(TB_SMALL) --seed $(SEED) --out $(GATES_DIR)/top_smoke/vec > $(GATES_DIR)/top_smoke/model.log 2>&1 \
	  || { cat $(GATES_DIR)/top_smoke/model.log; exit 1; }
	$(call gate_sim_test,top_smoke,$(GATES_DIR)/tb_top_gates_$(BUILD).f,tb_top,$(GATES_NETLIST),+vec=$(abspath $(GATES_DIR)/top_smoke/vec) +seed=$(SEED))
	@$(call gates_checked,top_smoke)

# Reset from unknown state, idle and random known inputs, a second reset in traffic
gates-top_reset: $(GATES_NETLIST) $(GATES_DIR)/tb_top_reset_$(BUILD).f
	$(call gate_sim_test,top_reset,$(GATES_DIR)/tb_top_reset_$(BUILD).f,tb_top_reset,$(GATES_NETLIST),+seed=$(SEED))
	@$(call gates_checked,top_reset)

# The engine through the unit layout flow at a reduced lane count. The unit
# flow names each unit's top pud_<unit> and reads its file list as it is, so
# the top, the sources and the lane count are given to it from here.
ENGINE_PNR_LANES ?= 32
ENGINE_PNR_CORES ?= 4
ENGINE_PNR_STAGES ?= synth layout eq gates report
ENGINE_GATE_VEC := $(abspath $(BUILD_DIR))/pnr/engine/gates/lanes32_soft.vec

pnr_gate_tb_engine := tb_engine
pnr_gate_files_engine := $(MACRO_MODELS) dv/engine/tb_engine.sv
pnr_gate_args_engine = +vectors=$(ENGINE_GATE_VEC) +stall=20 +expect_soft
pnr_gate_vec_engine = $(ENGINE_GATE_VEC)

$(ENGINE_GATE_VEC):
	@mkdir -p $(dir $@)
	$(PYTHON) dv/engine/gen_vectors.py --suite lanes32_soft --seed $(SEED) --out $@

.PHONY: pnr-engine_lanes
pnr-engine_lanes:
	@status=0; \
	for stage in $(ENGINE_PNR_STAGES); do \
	  PNR_TOP=pud_ldpc_engine $(MAKE) --no-print-directory pnr-$$stage-engine PNR_UNITS=engine PNR_CORES=$(ENGINE_PNR_CORES) \
	    pnr_top=pud_ldpc_engine 'pnr_sources=-I rtl/include -f rtl/engine/engine.f -G Z_LANES=$(ENGINE_PNR_LANES)' \
	    || { status=1; echo "FAIL pnr-$$stage-engine at $(ENGINE_PNR_LANES) lanes"; case $$stage in synth|layout) break ;; esac; }; \
	done; \
	exit $$status
