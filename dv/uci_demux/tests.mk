# UCI demultiplexer routing, both ingest widths, and the conservation proof
TESTS += uci_demux uci_demux_small
FORMAL_JOBS += uci_demux

UCI_DEMUX_OUT = $(abspath $(BUILD_DIR))/uci_demux

test-uci_demux:
	@mkdir -p $(UCI_DEMUX_OUT)
	$(PYTHON) dv/uci_demux/gen_uci_demux.py --lanes 16 --seed $(SEED) --stim $(UCI_DEMUX_OUT)/uci_demux.stim --exp $(UCI_DEMUX_OUT)/uci_demux.exp
	$(call sim_test,uci_demux,dv/ingest/tb_ingest.f,tb_ingest,-GLLR_LANES=16 +stim=$(UCI_DEMUX_OUT)/uci_demux.stim +exp=$(UCI_DEMUX_OUT)/uci_demux.exp)

test-uci_demux_small:
	@mkdir -p $(UCI_DEMUX_OUT)
	$(PYTHON) dv/uci_demux/gen_uci_demux.py --lanes 8 --seed $(SEED) --stim $(UCI_DEMUX_OUT)/uci_demux_small.stim --exp $(UCI_DEMUX_OUT)/uci_demux_small.exp
	$(call sim_test,uci_demux_small,dv/ingest/tb_ingest.f,tb_ingest,-GLLR_LANES=8 +stim=$(UCI_DEMUX_OUT)/uci_demux_small.stim +exp=$(UCI_DEMUX_OUT)/uci_demux_small.exp)

# The routing test from a random register state of the demultiplexer
TESTS += uci_demux_random

test-uci_demux_random:
	@mkdir -p $(UCI_DEMUX_OUT)
	$(PYTHON) dv/uci_demux/gen_uci_demux.py --lanes 16 --seed $(SEED) --stim $(UCI_DEMUX_OUT)/uci_demux_random.stim --exp $(UCI_DEMUX_OUT)/uci_demux_random.exp
	$(call sim_test_random,uci_demux_random,dv/ingest/tb_ingest.f,tb_ingest,-GLLR_LANES=16 +stim=$(UCI_DEMUX_OUT)/uci_demux_random.stim +exp=$(UCI_DEMUX_OUT)/uci_demux_random.exp,pud_uci_demux,$(SEED))

formal-uci_demux:
	@mkdir -p $(UCI_DEMUX_OUT)
	rm -rf $(UCI_DEMUX_OUT)/conserve_*
	sby -f --prefix $(UCI_DEMUX_OUT)/conserve formal/uci_demux/conserve.sby > $(UCI_DEMUX_OUT)/formal.log 2>&1; \
	  status=$$?; grep "DONE" $(UCI_DEMUX_OUT)/formal.log; \
	  [ $$status -eq 0 ] && [ $$(grep -c "DONE (PASS" $(UCI_DEMUX_OUT)/formal.log) -eq 2 ]
