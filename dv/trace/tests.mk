# Port traces against release 1.0, outside CI. Each listed top-level test
# runs twice on the same vectors, once on this tree's RTL and once on the
# RTL of the release commit taken from the repository history, both under
# this tree's testbench, and the traces of every transfer at every port of
# pud_top must be equal apart from completion record word 3. This adds
# nothing to TESTS. With TRACE_EXACT=1 the older commit must have the
# present port list and record format (a recent main, say): its own top then
# runs unwrapped and unpatched, and every field is compared.
TRACE_RELEASE ?= f264e90
TRACE_EXACT ?=
TRACE_RELEASE_TESTS := smoke customer rv_sequence ack_latency random_s1 quiesce bg1_z2 bg2_z3
TRACE_EXACT_TESTS := ack2_hop ack2_hop_edge random_s2 random_urgent_s1 preempt_harq4 preempt_quiesce_h4 \
  gov_quiesce random_gov_s1 reset_alone
TRACE_TESTS ?= $(TRACE_RELEASE_TESTS) $(if $(TRACE_EXACT),$(TRACE_EXACT_TESTS))
TRACE_BUILDS := large small
TRACE_DIR := $(BUILD_DIR)/trace
TRACE_TREE := $(TRACE_DIR)/release-$(TRACE_RELEASE)$(if $(TRACE_EXACT),-exact)
TRACE_RELEASE_F := $(TRACE_TREE)/release_$(BUILD).f

# Model options, testbench options and seed of each test, as in dv/tb/tests.mk
TRACE_MODEL_smoke := $(TB_SMALL)
TRACE_MODEL_customer := $(TB_CUSTOMER)
TRACE_MODEL_rv_sequence := $(TB_RV_SEQUENCE)
TRACE_MODEL_ack_latency := $(TB_ACK_LATENCY)
TRACE_TB_ack_latency := +max_ack_latency=64 +llr_gap_pct=0 +ack_ready_pct=100
TRACE_MODEL_random_s1 := --random $(TOP_RANDOM_JOBS) --harq4-share 0
TRACE_TB_random_s1 := $(TOP_RANDOM_OPTS)
TRACE_SEED_random_s1 := 1
TRACE_MODEL_bg1_z2 := --bg 1 --zc 2 --ack 3 --csi1 8
TRACE_MODEL_bg2_z3 := --bg 2 --zc 3 --ack 3
TRACE_MODEL_quiesce := $(TB_RESET)
TRACE_TB_quiesce := +reset_after_beats=200 +reset_on_harq_reads +quiesce +quiesce_limit=200000

# Against a recent commit only, because the release has no 4-bit storage,
# URGENT or governor. Between them they carry HARQ-ACK and CSI part 1 of 1
# and 2 bits, Reed-Muller HARQ-ACK and CSI parts 1 and 2 of 3 to 11 bits at
# every Qm, polar payloads, parking of 8- and 4-bit blocks, governed jobs,
# and quiesce and resets in mid-traffic. The governor's
# post-check is left to the top-level tests, since both runs are compared.
TRACE_MODEL_ack2_hop := --bg 2 --zc 52 --ack 2 --hops 2 --csi1 10
TRACE_MODEL_ack2_hop_edge := $(TB_ACK2_HOP_EDGE)
TRACE_TB_ack2_hop_edge := +check_stats
TRACE_MODEL_random_s2 := --random $(TOP_RANDOM_JOBS)
TRACE_TB_random_s2 := $(TOP_RANDOM_OPTS)
TRACE_SEED_random_s2 := 2
TRACE_MODEL_random_urgent_s1 := --random $(TOP_RANDOM_JOBS) --urgent-share $(TOP_RANDOM_URGENT_SHARE)
TRACE_TB_random_urgent_s1 := +min_parked=1 $(TOP_RANDOM_OPTS)
TRACE_SEED_random_urgent_s1 := 1
TRACE_MODEL_preempt_harq4 := $(TB_PRE_HARQ4)
TRACE_TB_preempt_harq4 := +min_parked=4 +check_stats
TRACE_MODEL_preempt_quiesce_h4 := $(TB_PRE_LU_H4)
TRACE_TB_preempt_quiesce_h4 := +reset_on_park $(TB_PRE_QUIESCE)
TRACE_MODEL_gov_quiesce = $(TB_GOV_RESET) --build $(BUILD)
TRACE_TB_gov_quiesce := +gov_log=$(abspath $(TRACE_DIR))/gov_quiesce/governor.log $(GOV_TIMEOUT) +reset_after_beats=200 +reset_on_harq_reads +quiesce +quiesce_limit=200000
TRACE_MODEL_random_gov_s1 = --random $(TOP_RANDOM_JOBS) --gov-mix --build $(BUILD)
TRACE_TB_random_gov_s1 := +gov_log=$(abspath $(TRACE_DIR))/random_gov_s1/governor.log $(TOP_RANDOM_GOV_OPTS)
TRACE_SEED_random_gov_s1 := 1
TRACE_MODEL_reset_alone := $(TB_RESET_ALONE)
TRACE_TB_reset_alone := +reset_after_beats=200 +reset_on_harq_reads +quiesce +quiesce_limit=200000 +reset_alone +check_stats

.PHONY: trace-release trace-release-build
trace-release:
	@for b in $(TRACE_BUILDS); do \
	  $(MAKE) --no-print-directory -k trace-release-build BUILD=$$b || fail=1; \
	done; \
	[ -z "$$fail" ] && echo "trace-release: every trace equals $(TRACE_RELEASE)$(if $(TRACE_EXACT), in every field)"

trace-release-build: $(addprefix trace-,$(TRACE_TESTS))

# The release RTL comes out of the history into the build folder, with the
# checkers and memory models that bind to it. The testbench itself is this
# tree's, so both runs trace the same way. The release top is renamed and
# wrapped in a top with the present port list, whose soft stream stays idle.
# The HARQ read pacing, which a later review added on purpose, is applied to
# the release RTL as a patch, so that every other cycle is still compared.
$(TRACE_TREE)/.done:
	rm -rf $(TRACE_TREE)
	mkdir -p $(TRACE_TREE)
	top=$$(git rev-parse --show-toplevel) && git -C "$$top" archive -o $(abspath $(TRACE_TREE)).tar $(TRACE_RELEASE) rtl dv/checkers dv/models dv/tb/tb_top.f
	tar -x -f $(TRACE_TREE).tar -C $(TRACE_TREE)
ifeq ($(TRACE_EXACT),)
	sed -i 's/^module pud_top #(/module pud_top_release #(/' $(TRACE_TREE)/rtl/top/pud_top.v
	patch -s -p1 -d $(TRACE_TREE) < dv/trace/harq_read_pacing.patch
endif
	touch $@

$(TRACE_RELEASE_F): $(TRACE_TREE)/.done dv/tb/tb_top.f
	sed -e 's#^+incdir+\([^/]\)#+incdir+$(abspath $(TRACE_TREE))/\1#' -e '/^[+-]/!s#^\([^/]\)#$(abspath $(TRACE_TREE))/\1#' \
	  $(TRACE_TREE)/rtl/pud_$(BUILD).f > $@.tmp
	grep -v -e '^+' -e '^dv/tb/' -e '^dv/common/' $(TRACE_TREE)/dv/tb/tb_top.f | sed 's#^#$(abspath $(TRACE_TREE))/#' >> $@.tmp
	grep -e '^dv/tb/' -e '^dv/common/' dv/tb/tb_top.f | sed 's#^#$(CURDIR)/#' >> $@.tmp
	$(if $(TRACE_EXACT),,echo $(CURDIR)/dv/trace/pud_top_release.sv >> $@.tmp)
	mv $@.tmp $@

# $(1) test name
define trace_test
.PHONY: trace-$(1)
trace-$(1): $(TB_TOP_F) $(TRACE_RELEASE_F)
	@mkdir -p $(TRACE_DIR)/$(1)
	$(PYTHON) model/pusch.py $(TRACE_MODEL_$(1)) --seed $(or $(TRACE_SEED_$(1)),$(SEED)) --out $(TRACE_DIR)/$(1)/vec > $(TRACE_DIR)/$(1)/model.log 2>&1 || { cat $(TRACE_DIR)/$(1)/model.log; exit 1; }
	rm -f $(TRACE_DIR)/$(1)/current_$(BUILD).trace $(TRACE_DIR)/$(1)/release_$(BUILD).trace
	$$(call sim_test,trace_current_$(BUILD)_$(1),$(TB_TOP_F),tb_top,+vec=$(abspath $(TRACE_DIR)/$(1)/vec) +seed=$(or $(TRACE_SEED_$(1)),$(SEED)) $(TRACE_TB_$(1)) +trace=$(abspath $(TRACE_DIR)/$(1)/current_$(BUILD).trace) $(TB_OPTS))
	$$(call sim_test,trace_release_$(BUILD)_$(1),$(TRACE_RELEASE_F),tb_top,+vec=$(abspath $(TRACE_DIR)/$(1)/vec) +seed=$(or $(TRACE_SEED_$(1)),$(SEED)) $(TRACE_TB_$(1)) $(if $(TRACE_EXACT),,+no_ring_index) +trace=$(abspath $(TRACE_DIR)/$(1)/release_$(BUILD).trace))
	$(PYTHON) dv/trace/compare.py $(if $(TRACE_EXACT),--exact) $(TRACE_DIR)/$(1)/current_$(BUILD).trace $(TRACE_DIR)/$(1)/release_$(BUILD).trace
endef

$(foreach t,$(TRACE_TESTS),$(eval $(call trace_test,$(t))))
