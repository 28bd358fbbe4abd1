TESTS += frontend

FE_VEC := $(BUILD_DIR)/frontend/vec

test-frontend:
	@mkdir -p $(FE_VEC)
	$(PYTHON) dv/frontend/gen_fe.py --seed $(SEED) --jobs 160 --out $(FE_VEC)
	$(call sim_test,frontend,dv/frontend/tb_frontend.f,tb_frontend,+vec=$(abspath $(FE_VEC)))
