# Tool commands for simulation, lint, synthesis, layout and equivalence
SIM := poppy sim

# $(1) test name, $(2) file list, $(3) top module, $(4) extra options
define sim_test
	@mkdir -p $(BUILD_DIR)/sim/$(1)
	$(SIM) -f $(2) --top $(3) --seed $(SEED) $(4) +build=$(BUILD) > $(BUILD_DIR)/sim/$(1)/sim.log 2>&1; \
	  status=$$?; tail -n 5 $(BUILD_DIR)/sim/$(1)/sim.log; exit $$status
endef
