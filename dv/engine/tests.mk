# LDPC engine and shift network
ENGINE_BUILD := $(BUILD_DIR)/engine

TESTS += engine engine_random engine_large engine_r2 engine_rom shift engine_timing engine_gov

# The governor checker must have seen blocks: $(1) test name
engine_gov_checked = grep -E "engine governor: [1-9][0-9]* blocks checked" $(BUILD_DIR)/sim/$(1)/sim.log || \
  { echo "engine governor checker saw no block"; exit 1; }

test-engine:
	@mkdir -p $(ENGINE_BUILD)
	$(PYTHON) dv/engine/gen_vectors.py --suite engine --seed $(SEED) --out $(ENGINE_BUILD)/engine.vec
	$(call sim_test,engine,dv/engine/tb_engine.f,tb_engine,+vectors=$(abspath $(ENGINE_BUILD)/engine.vec))
	@$(call engine_gov_checked,engine)

# The same blocks from a random register state of the engine
test-engine_random:
	@mkdir -p $(ENGINE_BUILD)/random
	$(PYTHON) dv/engine/gen_vectors.py --suite engine --seed $(SEED) --out $(ENGINE_BUILD)/random/engine.vec
	$(call sim_test_random,engine_random,dv/engine/tb_engine.f,tb_engine,+vectors=$(abspath $(ENGINE_BUILD)/random/engine.vec),pud_ldpc_engine,$(SEED))
	@$(call engine_gov_checked,engine_random)

test-engine_large:
	@mkdir -p $(ENGINE_BUILD)
	$(PYTHON) dv/engine/gen_vectors.py --suite large --seed $(SEED) --out $(ENGINE_BUILD)/large.vec
	$(call sim_test,engine_large,dv/engine/tb_engine.f,tb_engine,+vectors=$(abspath $(ENGINE_BUILD)/large.vec) +stall=50 +quiesce)
	@$(call engine_gov_checked,engine_large)

# Test schedule with same-column writes one and two cycles apart
test-engine_r2:
	@mkdir -p $(ENGINE_BUILD)/r2
	$(PYTHON) model/ldpc_schedule.py --variant r2 $(ENGINE_BUILD)/r2
	$(PYTHON) dv/engine/gen_vectors.py --suite r2 --schedule r2 --seed $(SEED) --out $(ENGINE_BUILD)/r2/r2.vec
	sed -e 's|^\.\./\.\./build/engine/r2/|$(abspath $(ENGINE_BUILD))/r2/|' -e 's|^\.\./\.\./|$(CURDIR)/|' \
	  -e 's|^\.\./|$(CURDIR)/dv/|' -e 's|^\([a-z_]*\.sv\)$$|$(CURDIR)/dv/engine/\1|' \
	  -e 's|^+incdir+\.\./\.\./|+incdir+$(CURDIR)/|' dv/engine/tb_engine_r2.f > $(ENGINE_BUILD)/r2/tb_engine_r2.f
	$(call sim_test,engine_r2,$(ENGINE_BUILD)/r2/tb_engine_r2.f,tb_engine,+vectors=$(abspath $(ENGINE_BUILD)/r2/r2.vec) +expect_r2)
	@$(call engine_gov_checked,engine_r2)

# Every row count of both graphs: each decision at T_DEC + i T_ITER from the
# stamp, with the figures of the committed table, which must equal a fresh run
# of its generator
test-engine_timing:
	@mkdir -p $(ENGINE_BUILD)/timing
	$(PYTHON) dv/engine/gen_iteration_timing.py $(ENGINE_BUILD)/timing/iteration_timing.rst
	cmp $(ENGINE_BUILD)/timing/iteration_timing.rst doc/iteration_timing.rst
	$(PYTHON) dv/engine/gen_vectors.py --suite timing --seed $(SEED) --out $(ENGINE_BUILD)/timing/timing.vec
	$(call sim_test,engine_timing,dv/engine/tb_engine.f,tb_engine,+vectors=$(abspath $(ENGINE_BUILD)/timing/timing.vec))
	@$(call engine_gov_checked,engine_timing)

# Governed blocks under our own TIME, which starts 8,192 cycles before its
# wrap and jumps ahead by 2^30 during block 7. The simulator checks the bits
# at the iterations each block reports, and the reference the rest.
ENGINE_GOV_TIME := +time_start=ffffe000 +jump_block=7 +jump_delay=3000 +jump=40000000
test-engine_gov:
	@mkdir -p $(ENGINE_BUILD)/gov
	$(PYTHON) dv/engine/gen_vectors.py --suite gov --seed $(SEED) --out $(ENGINE_BUILD)/gov/gov.vec \
	  --info $(ENGINE_BUILD)/gov/gov.json
	$(call sim_test,engine_gov,dv/engine/tb_engine.f,tb_engine,+vectors=$(abspath $(ENGINE_BUILD)/gov/gov.vec) \
	  $(ENGINE_GOV_TIME) +results=$(abspath $(ENGINE_BUILD)/gov/results.txt))
	@$(call engine_gov_checked,engine_gov)
	$(PYTHON) dv/engine/check_gov.py --info $(ENGINE_BUILD)/gov/gov.json --results $(ENGINE_BUILD)/gov/results.txt

test-shift:
	$(call sim_test,shift,dv/engine/tb_shift.f,tb_shift,)

# The ROM modules must match their generator
ENGINE_ROMS := pud_bg_entry_rom.v pud_bg_layer_rom.v pud_crc_rom.v

test-engine_rom:
	@mkdir -p $(ENGINE_BUILD)/rom
	$(PYTHON) model/ldpc_schedule.py $(ENGINE_BUILD)/rom
	for rom in $(ENGINE_ROMS); do cmp $(ENGINE_BUILD)/rom/$$rom rtl/engine/$$rom || exit 1; done

# Shift network equals rotation modulo Zc at 8 and 16 lanes
FORMAL_JOBS += shift
formal-shift:
	@mkdir -p $(ENGINE_BUILD)/formal
	sby -f --prefix $(ENGINE_BUILD)/formal/shift formal/shift/shift.sby > $(ENGINE_BUILD)/formal/sby.log 2>&1; \
	  status=$$?; grep "DONE" $(ENGINE_BUILD)/formal/sby.log; \
	  [ $$status -eq 0 ] && [ $$(grep -c "DONE (PASS" $(ENGINE_BUILD)/formal/sby.log) -eq 2 ]

# Stop decision of the stop unit, unbounded by k-induction, and the whole
# engine's stop bound at 32 lanes, bounded. Each has a run with its decision
# delay or its bound cut short, which must fail, and the stop unit a cover
# run that reaches every kind of decision. The runs of a job go side by side.
FORMAL_JOBS += engine_stop engine_bound
ENGINE_FORMAL_SBY_engine_stop := stop
ENGINE_FORMAL_SBY_engine_bound := engine
ENGINE_FORMAL_TASKS_engine_stop := prove weak cover
ENGINE_FORMAL_TASKS_engine_bound := prove weak
ENGINE_FORMAL_DONE_prove := DONE (PASS, rc=0)
ENGINE_FORMAL_DONE_cover := DONE (PASS, rc=0)
ENGINE_FORMAL_DONE_weak := DONE (FAIL, rc=0)

# The stop unit's proof alone, as the test that kills a mutant of the stop
# unit's syndrome timing, which no simulation reaches
.PHONY: test-engine_stop_proof
test-engine_stop_proof:
	@mkdir -p $(ENGINE_BUILD)/formal
	sby -f -d $(abspath $(ENGINE_BUILD))/formal/stop_proof formal/engine/stop.sby prove \
	  > $(ENGINE_BUILD)/formal/stop_proof.log 2>&1; \
	  grep "DONE" $(ENGINE_BUILD)/formal/stop_proof.log; \
	  grep -qF "DONE (PASS, rc=0)" $(ENGINE_BUILD)/formal/stop_proof.log

.PHONY: formal-engine_stop formal-engine_bound
formal-engine_stop formal-engine_bound: formal-%:
	@mkdir -p $(ENGINE_BUILD)/formal
	@for task in $(ENGINE_FORMAL_TASKS_$*); do \
	  sby -f -d $(abspath $(ENGINE_BUILD))/formal/$(ENGINE_FORMAL_SBY_$*)_$$task \
	    formal/engine/$(ENGINE_FORMAL_SBY_$*).sby $$task \
	    > $(ENGINE_BUILD)/formal/$(ENGINE_FORMAL_SBY_$*)_$$task.log 2>&1 & \
	done; wait
	@fail=0; for task in $(ENGINE_FORMAL_TASKS_$*); do \
	  log=$(ENGINE_BUILD)/formal/$(ENGINE_FORMAL_SBY_$*)_$$task.log; \
	  grep -E "failed assertion|asserted in frame|Reached cover|DONE" $$log; \
	  case $$task in \
	    prove) grep -qF "$(ENGINE_FORMAL_DONE_prove)" $$log || fail=1 ;; \
	    cover) grep -qF "$(ENGINE_FORMAL_DONE_cover)" $$log || fail=1 ;; \
	    *) grep -qF "$(ENGINE_FORMAL_DONE_weak)" $$log || fail=1 ;; \
	  esac; \
	done; exit $$fail

# Governor arithmetic: the cap and the backstop time against the interface
# chapter's formulas, as a chain of lemmas, each proved unbounded by
# k-induction on each build with the lemmas before it taken as given. The
# split run proves the backstop product's byte halves, which the lemmas take
# as given. The early runs check the backstop and the cap one cycle too soon
# and must fail, and the cover run reaches each clamp of the cap and both
# wraps. The two builds' runs go side by side, lemma after lemma.
FORMAL_JOBS += engine_gov
ENGINE_GOV_LEMMAS := $(shell seq 1 30)
ENGINE_GOV_TASKS := split early_backstop early_cap cover

.PHONY: formal-engine_gov
formal-engine_gov:
	@mkdir -p $(ENGINE_BUILD)/formal
	@for lemma in $(ENGINE_GOV_LEMMAS); do \
	  for task in lemma$$lemma lemma$${lemma}_small; do \
	    sby -f -d $(abspath $(ENGINE_BUILD))/formal/gov_$$task formal/engine/gov.sby $$task \
	      > $(ENGINE_BUILD)/formal/gov_$$task.log 2>&1 & \
	  done; wait; \
	done
	@for task in $(ENGINE_GOV_TASKS); do \
	  sby -f -d $(abspath $(ENGINE_BUILD))/formal/gov_$$task formal/engine/gov.sby $$task \
	    > $(ENGINE_BUILD)/formal/gov_$$task.log 2>&1; \
	done
	@fail=0; for task in $(foreach lemma,$(ENGINE_GOV_LEMMAS),lemma$(lemma) lemma$(lemma)_small) \
	  $(ENGINE_GOV_TASKS); do \
	  log=$(ENGINE_BUILD)/formal/gov_$$task.log; \
	  echo "$$task: $$(grep -E "failed assertion|reached cover|DONE" $$log | tr '\n' ' ')"; \
	  case $$task in \
	    early_*) grep -qF "DONE (FAIL, rc=0)" $$log || fail=1 ;; \
	    *) grep -qF "DONE (PASS, rc=0)" $$log || fail=1 ;; \
	  esac; \
	done; exit $$fail

# Mutants of the governor that no simulation can tell apart, each proved equal
# to the governor from reset wherever the engine reads it, on both builds.
# ENGINE_EQUIV_PORTS_<id> says whether the governor's own ports still differ.
ENGINE_EQUIV_MUTANTS := M45
ENGINE_EQUIV_PORTS_M45 := differ
FORMAL_JOBS += $(addprefix engine_equiv_,$(ENGINE_EQUIV_MUTANTS))

.PHONY: $(addprefix formal-engine_equiv_,$(ENGINE_EQUIV_MUTANTS))
$(addprefix formal-engine_equiv_,$(ENGINE_EQUIV_MUTANTS)): formal-engine_equiv_%:
	@rm -rf $(ENGINE_BUILD)/formal/equiv_$* $(ENGINE_BUILD)/formal/equiv_$*_small
	$(PYTHON) formal/engine/gov_equiv.py --mutant $* --out $(ENGINE_BUILD)/formal/equiv_$* \
	  --ports $(ENGINE_EQUIV_PORTS_$*)
	$(PYTHON) formal/engine/gov_equiv.py --mutant $* --out $(ENGINE_BUILD)/formal/equiv_$*_small \
	  --ports $(ENGINE_EQUIV_PORTS_$*) --small

# SOFT blocks beside blocks without it, every soft line against the reference,
# with the soft stream and the decoded stream held apart at random
TESTS += engine_soft engine_soft_gov
test-engine_soft:
	@mkdir -p $(ENGINE_BUILD)/soft
	$(PYTHON) dv/engine/gen_vectors.py --suite soft --seed $(SEED) --out $(ENGINE_BUILD)/soft/soft.vec
	$(call sim_test,engine_soft,dv/engine/tb_engine.f,tb_engine,+vectors=$(abspath $(ENGINE_BUILD)/soft/soft.vec) \
	  +soft_stall=60 +expect_soft)
	@$(call engine_gov_checked,engine_soft)

# The governed blocks with SOFT: cap and deadline stops
test-engine_soft_gov:
	@mkdir -p $(ENGINE_BUILD)/soft_gov
	$(PYTHON) dv/engine/gen_vectors.py --suite soft_gov --seed $(SEED) --out $(ENGINE_BUILD)/soft_gov/soft_gov.vec \
	  --info $(ENGINE_BUILD)/soft_gov/soft_gov.json
	$(call sim_test,engine_soft_gov,dv/engine/tb_engine.f,tb_engine,+vectors=$(abspath $(ENGINE_BUILD)/soft_gov/soft_gov.vec) \
	  $(ENGINE_GOV_TIME) +results=$(abspath $(ENGINE_BUILD)/soft_gov/results.txt) +expect_soft)
	@$(call engine_gov_checked,engine_soft_gov)
	$(PYTHON) dv/engine/check_gov.py --info $(ENGINE_BUILD)/soft_gov/soft_gov.json --results $(ENGINE_BUILD)/soft_gov/results.txt

# Soft buffer and packer alone: every lifting size of both graphs, fillers up
# to several columns and N_ref limits, against the HARQ image layout, at 384
# lanes with a held stream and with an always ready one for the rate, and at
# 32 lanes, where the buffer has a single bank
TESTS += engine_pack engine_pack_rate engine_pack_lanes32
# Each test writes its cases to a file of its own, since the two may run at once
test-engine_pack test-engine_pack_rate: test-engine_pack%:
	@mkdir -p $(ENGINE_BUILD)/pack
	$(PYTHON) dv/engine/gen_soft.py --lanes 384 --seed $(SEED) --out $(ENGINE_BUILD)/pack/cases$*.txt
	$(call sim_test,engine_pack$*,dv/engine/tb_soft.f,tb_soft,+cases=$(abspath $(ENGINE_BUILD)/pack/cases$*.txt) \
	  $(if $*,+ready=100,+ready=60))

test-engine_pack_lanes32:
	@mkdir -p $(ENGINE_BUILD)/pack
	$(PYTHON) dv/engine/gen_soft.py --lanes 32 --seed $(SEED) --out $(ENGINE_BUILD)/pack/cases32.txt
	$(call sim_test,engine_pack_lanes32,dv/engine/tb_soft.f,tb_soft,+cases=$(abspath $(ENGINE_BUILD)/pack/cases32.txt) \
	  -GZ_LANES=32 +ready=60)

# SOFT rate with early stops: five BG1 Zc = 384 blocks of 792 lines that stop
# after one iteration, with both output streams always ready. Each packet
# takes one cycle per line and at most two more at the filler gap.
TESTS += engine_soft_rate
test-engine_soft_rate:
	@mkdir -p $(ENGINE_BUILD)/soft_rate
	$(PYTHON) dv/engine/gen_vectors.py --suite soft_rate --seed $(SEED) --out $(ENGINE_BUILD)/soft_rate/soft_rate.vec
	$(call sim_test,engine_soft_rate,dv/engine/tb_engine.f,tb_engine,+vectors=$(abspath $(ENGINE_BUILD)/soft_rate/soft_rate.vec) \
	  +stall=0 +soft_stall=0 +expect_soft +soft_span=2)
