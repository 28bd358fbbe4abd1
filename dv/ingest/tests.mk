# Ingest framing and descrambling, both ingest widths
TESTS += ingest ingest_small

INGEST_OUT = $(abspath $(BUILD_DIR))/ingest

test-ingest:
	@mkdir -p $(INGEST_OUT)
	$(PYTHON) dv/ingest/gen_ingest.py --lanes 16 --seed $(SEED) --stim $(INGEST_OUT)/ingest.stim --exp $(INGEST_OUT)/ingest.exp
	$(call sim_test,ingest,dv/ingest/tb_ingest.f,tb_ingest,-GLLR_LANES=16 +stim=$(INGEST_OUT)/ingest.stim +exp=$(INGEST_OUT)/ingest.exp)

test-ingest_small:
	@mkdir -p $(INGEST_OUT)
	$(PYTHON) dv/ingest/gen_ingest.py --lanes 8 --seed $(SEED) --stim $(INGEST_OUT)/ingest_small.stim --exp $(INGEST_OUT)/ingest_small.exp
	$(call sim_test,ingest_small,dv/ingest/tb_ingest.f,tb_ingest,-GLLR_LANES=8 +stim=$(INGEST_OUT)/ingest_small.stim +exp=$(INGEST_OUT)/ingest_small.exp)

# Back-to-back jobs with one-beat symbols and no backpressure: no stall inside a job
TESTS += ingest_rate ingest_rate_small

test-ingest_rate:
	@mkdir -p $(INGEST_OUT)
	$(PYTHON) dv/ingest/gen_ingest.py --rate --lanes 16 --seed $(SEED) --stim $(INGEST_OUT)/ingest_rate.stim --exp $(INGEST_OUT)/ingest_rate.exp
	$(call sim_test,ingest_rate,dv/ingest/tb_ingest.f,tb_ingest,-GLLR_LANES=16 +full_rate +stim=$(INGEST_OUT)/ingest_rate.stim +exp=$(INGEST_OUT)/ingest_rate.exp)

test-ingest_rate_small:
	@mkdir -p $(INGEST_OUT)
	$(PYTHON) dv/ingest/gen_ingest.py --rate --lanes 8 --seed $(SEED) --stim $(INGEST_OUT)/ingest_rate_small.stim --exp $(INGEST_OUT)/ingest_rate_small.exp
	$(call sim_test,ingest_rate_small,dv/ingest/tb_ingest.f,tb_ingest,-GLLR_LANES=8 +full_rate +stim=$(INGEST_OUT)/ingest_rate_small.stim +exp=$(INGEST_OUT)/ingest_rate_small.exp)

# The framing test from a random register state of the ingest
TESTS += ingest_random

test-ingest_random:
	@mkdir -p $(INGEST_OUT)
	$(PYTHON) dv/ingest/gen_ingest.py --lanes 16 --seed $(SEED) --stim $(INGEST_OUT)/ingest_random.stim --exp $(INGEST_OUT)/ingest_random.exp
	$(call sim_test_random,ingest_random,dv/ingest/tb_ingest.f,tb_ingest,-GLLR_LANES=16 +stim=$(INGEST_OUT)/ingest_random.stim +exp=$(INGEST_OUT)/ingest_random.exp,pud_ingest,$(SEED))
