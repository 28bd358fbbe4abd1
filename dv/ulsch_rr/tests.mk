TESTS += ulsch_rr_large ulsch_rr_small

ULSCH_RR_VEC := $(abspath $(BUILD_DIR))/ulsch_rr/vec-$(SEED)

$(ULSCH_RR_VEC)/sizes.hex: dv/ulsch_rr/ulsch_rr_ref.py
	$(PYTHON) dv/ulsch_rr/ulsch_rr_ref.py --out $(ULSCH_RR_VEC) --seed $(SEED)

TEST_PREP += $(ULSCH_RR_VEC)/sizes.hex

test-ulsch_rr_large: $(ULSCH_RR_VEC)/sizes.hex
	$(call sim_test,ulsch_rr_large,dv/ulsch_rr/tb_ulsch_rr.f,tb_ulsch_rr,-GLLR_LANES=16 +vec=$(ULSCH_RR_VEC))

test-ulsch_rr_small: $(ULSCH_RR_VEC)/sizes.hex
	$(call sim_test,ulsch_rr_small,dv/ulsch_rr/tb_ulsch_rr.f,tb_ulsch_rr,-GLLR_LANES=8 +vec=$(ULSCH_RR_VEC))

# Full-rate intake per modulation order, large build: Qm and stall cycles allowed per block
ULSCH_RR_RATES := 1:1 2:2 4:4 6:1 8:2

define ulsch_rr_rate
TESTS += ulsch_rr_rate_qm$(1)
TEST_PREP += $$(abspath $$(BUILD_DIR))/ulsch_rr/rate-qm$(1)/sizes.hex

$$(abspath $$(BUILD_DIR))/ulsch_rr/rate-qm$(1)/sizes.hex: dv/ulsch_rr/ulsch_rr_ref.py
	$$(PYTHON) dv/ulsch_rr/ulsch_rr_ref.py --out $$(abspath $$(BUILD_DIR))/ulsch_rr/rate-qm$(1) --rate-qm $(1)

test-ulsch_rr_rate_qm$(1): $$(abspath $$(BUILD_DIR))/ulsch_rr/rate-qm$(1)/sizes.hex
	$$(call sim_test,ulsch_rr_rate_qm$(1),dv/ulsch_rr/tb_ulsch_rr.f,tb_ulsch_rr,-GLLR_LANES=16 +vec=$$(abspath $$(BUILD_DIR))/ulsch_rr/rate-qm$(1) +rate_limit=$(2))
endef

$(foreach rate,$(ULSCH_RR_RATES),$(eval $(call ulsch_rr_rate,$(word 1,$(subst :, ,$(rate))),$(word 2,$(subst :, ,$(rate))))))
