TESTS += ulsch_rr_large ulsch_rr_small

ULSCH_RR_VEC := $(abspath $(BUILD_DIR))/ulsch_rr/vec-$(SEED)

$(ULSCH_RR_VEC)/sizes.hex: dv/ulsch_rr/ulsch_rr_ref.py
	$(PYTHON) dv/ulsch_rr/ulsch_rr_ref.py --out $(ULSCH_RR_VEC) --seed $(SEED)

TEST_PREP += $(ULSCH_RR_VEC)/sizes.hex

test-ulsch_rr_large: $(ULSCH_RR_VEC)/sizes.hex
	$(call sim_test,ulsch_rr_large,dv/ulsch_rr/tb_ulsch_rr.f,tb_ulsch_rr,-GLLR_LANES=16 +vec=$(ULSCH_RR_VEC))

test-ulsch_rr_small: $(ULSCH_RR_VEC)/sizes.hex
	$(call sim_test,ulsch_rr_small,dv/ulsch_rr/tb_ulsch_rr.f,tb_ulsch_rr,-GLLR_LANES=8 +vec=$(ULSCH_RR_VEC))
