Verification
============

The block is verified against one transaction-level model, ``model/``, which
was written from this specification by engineers who did not read the RTL.
py3gpp is the independent implementation of the standard's functions, and the
model is compared with it wherever no saturation occurs. Every expected value
in a test comes from the model, from py3gpp, or from a unit reference script
written from the unit's chapter. None comes from the RTL.

Every handshake, FIFO and invariant carries a concurrent assertion in a bound
checker under ``dv/checkers/``, and every simulation runs with them. Tests run
on fixed seeds (``SEED``, default 7) with random backpressure on every output,
and each unit has at least one test that starts from a random register state.

Checks
------

=================  ==========================================================================
make target        what it runs
=================  ==========================================================================
``lint``           Verilator ``-Wall`` and slang on both builds, waivers in ``rtl/lint.vlt``
``elab``           synthesis read of both builds, refusing latches, loops, undriven and multiply driven nets
``test``           every unit and top-level test below, side by side
``formal``         the SymbiYosys proofs below
``mutants``        the one-line faults of ``dv/mutants/mutants.tsv`` on copies of the tree
``coverage``       line and branch coverage of ``rtl/`` and the cover points, over the benches of ``dv/coverage/benches.tsv`` under Verilator
``model``          the Murphi models of the HARQ ordering and of parking (outside CI)
``ber``            fixed-point BLER against the floating-point layered decoder (outside CI)
``ber-harq``       loss of 4-bit against 8-bit HARQ storage after combining, on the model (outside CI)
``synth``          slow-corner synthesis of a whole build or of one unit (outside CI)
``gates``          two top-level tests on the synthesized netlist from unknown values (outside CI)
``pnr``            layout of each unit, equivalence and unit test of the routed netlist (outside CI)
``trace-release``  port traces of eight top-level tests on both builds against the release 1.0 RTL, or of seventeen against any commit with ``TRACE_EXACT=1`` (outside CI, below)
``equiv-<unit>``   a unit's ports against the same unit at ``EQUIV_BASE``, bounded or proved (outside CI, Runs of the whole-top timing mends)
``ci``             lint, elab, formal, mutants, coverage, and test on the large build and its build-dependent part on the small one, side by side, with one closing count
=================  ==========================================================================

``make ci`` starts every check at once and gives each a quarter of the job
budget (``CI_JOBS``, the core count by default), with one job more for the
large build's tests and for the proofs and half the budget for coverage's
runs, which end last, and every check logs to its own file under
``build/ci/``. Each test counts as a check of its own and prints its time,
and so does each proof. Every simulation in CI runs on one simulator thread,
because the simulator otherwise starts a thread per core for every run, and
side by side those threads only compete for the same cores. The longest
tests (``TEST_LONGEST`` in the Makefile) and the longest proofs
(``FORMAL_LONGEST``) start first. The proofs run at the normal priority and
every other check at ``nice -n 10``, because the longest proof is the floor
of a CI run and runs on one core, so the other checks only fill the cores
that the proofs leave.

The large build runs every test. The small build runs only the tests whose
result depends on the build, which are the top-level tests (``top_*``) and
those that a test area adds to ``BUILD_DEPENDENT_TESTS`` (``regs_top`` and
``regs_top_ulsch``, which read the build's file list). Every other unit test
compiles the same bench from the same sources with the same options and seed
on either build, so its second run would repeat the first exactly. A new unit
test that reads the build's file list or options must be added to
``BUILD_DEPENDENT_TESTS``. ``make test BUILD=small`` still runs every test.

Top-level tests with the same model options share one model run, through
``dv/tb/model_cache.py``, and in CI the two builds share it too. The tests of
one bench with the same compile options share one simulator build, which the
first test compiles into ``build/sim/cache`` and the others load.

The coverage check compiles its models while the large build's tests run,
and runs each bench as soon as the test that writes its vectors has passed,
so a bench whose test failed fails coverage as well. Coverage needs 90% of the
branches of ``rtl/`` and every cover point of the bound checkers.
``dv/coverage/exclusions.tsv`` holds every exclusion with its reason. A new
bench is a row of ``dv/coverage/benches.tsv``: its file lists, top, options
and plus arguments, and the test that writes its vectors.

Check times
-----------

The closing ``.ci/run`` before the changes below took about 48 minutes on 8
cores, with the tests of each build at 36 minutes and the proofs at 32. The
figures here were taken on a shared 8-core machine at a load of 25 to 35,
with at most four of our own jobs at once, so a wall time is about three
times what an idle machine gives, and the CPU time is given beside it.

=============================  ====================================================  ====================================================  ==========================================================
change                         before                                                after                                                 measured by
=============================  ====================================================  ====================================================  ==========================================================
one simulator thread a run     53 s of CPU at the simulator's default, which ran     40 to 45 s at one thread, 43 to 47 s at two, with     the simulation of ``make test-top_customer``, run back to
                               eight threads here                                    the same log                                          back at each thread count
simulator build cache          2.4 s of CPU to compile and start the top-level       0.76 s to load it from the cache                      the top-level bench stopped at its first time step, run
                               bench                                                                                                       back to back
unit tests once                72 unit tests on both builds. On the large build,     on the large build only                               ``make test BUILD=large`` with two tests at once
                               53 of them took 1,342 s of job time and 469 s of
                               CPU, ``model`` alone 922 s and 238 s
shared model runs              150 model runs (76 large, 74 small), 59 s for the     88, one for each set of options                       the model commands of the top-level tests of both builds
                               mix of ``top_random_s1`` alone
coverage beside the tests      every bench waited for the whole large build's        each bench starts once its own test has passed        ``make ci``
                               test run
prerequisites side by side     the shared test inputs were made one after another,   made ``TEST_JOBS`` at a time                          ``make ci``
                               about 5 minutes before the first test started
every check at once            with ``CI_JOBS`` below 8, make held the small          every check starts at once                            ``make ci CI_JOBS=4``
                               build's tests back until another check ended
=============================  ====================================================  ====================================================  ==========================================================

Nothing was dropped: every test, proof, cover point and mutant row runs as
before, and only the small build's second runs of the unit tests are gone.
The random job mixes keep their 48 jobs, because no mutant row names a
top-level test and the cover points that only they reach have not been
counted.

A later round took the times again on the same shared machine, at a load of
12 to 35, with at most three of our own jobs, so the governor's cut is given
in simulated cycles, which the load does not change.
``make test BUILD=large`` with two tests at once ran its 229 tests in
1,793 s (227 passed and the two known failures), and their job times
added up to 3,573 s. The longest were ``top_preempt`` (300 s), ``top_preempt_p3`` (174 s),
``top_preempt_pin`` (164 s), ``top_preempt_p1`` (108 s), ``top_governor``
with its 12-job train (97 s), ``top_random_urgent_s2`` (91 s) and ``model``
(86 s). The random mixes without URGENT took 16 to 39 s each on the large
build and 18 to 25 s on the small one, those with URGENT 57 to 91 s. On the
small build ``top_preempt`` took 281 s, ``top_preempt_p3`` 114 s and
``top_preempt_p1`` 50 s. ``make formal-harq_quiesce`` took 377 s alone,
against 1,654 s and 2,287 s inside the two last whole CI runs, where each
proof shared the cores with about fourteen other jobs. Coverage's 20 models
took 1,796 s of build time at two at once, the top-level model 264 s of it,
and its runs of the top-level benches at -O0 took from 7 s to 348 s each
(``top_preempt_pin``). The runs of all 121 benches took 3,685 s of job time,
about as much as the large build's tests, and the whole check took 2,071 s
at two jobs and passed with 99.8% of lines (4,731 of 4,742), 99.7% of
branches (1,948 of 1,954) and 81 of 81 cover points, all before the
changes below. That round made these changes.

=============================  ====================================================  ====================================================  ==========================================================
change                         before                                                after                                                 measured by
=============================  ====================================================  ====================================================  ==========================================================
proofs ahead of the other      every check at the same priority, and                 the other checks at ``nice -n 10``; not yet timed     ``make ci``
checks                         ``formal-harq_quiesce`` four to six times as long     in a whole CI run
                               in CI as alone
longest tests first            the preemption tests and the random mixes with        ``TEST_LONGEST`` from the times above, and the         ``make test BUILD=large``
                               URGENT at the end of the test order, though           harq_quiesce proof first in ``FORMAL_LONGEST``
                               ``top_preempt`` was the longest test
shorter governor train         12 jobs, 122,398 simulated cycles on the large        6 jobs, 65,170 and 124,822 cycles, with the figure     ``make test-top_governor``, both builds
                               build and 239,452 on the small one                    held (Overload figure)
coverage runs at the end       a quarter of the budget, so at the end of a run       half the budget; not yet timed in a whole CI run      ``make ci``
                               about 23 minutes of coverage runs went on, on two
                               jobs, after every other check had ended
coverage models at -O1         models compiled at -O0: the 42 top-level benches      the models' fast code at -O1: 223 s for the same       ``dv/coverage/run.py`` on the tests' vectors of seed 7
                               of the large build took 3,442 s of job time, and      runs, each bench's coverage data equal to that at
                               the top-level model built in 264 s                    -O0 byte for byte, and the model built in 313 s
coverage times in the log      no time per coverage model or bench                   each model's build time and each bench's run time     ``make coverage``
=============================  ====================================================  ====================================================  ==========================================================

The round left three candidates untaken. Coverage cannot come from the test
runs themselves, because the simulator that runs the tests counts no line or
branch coverage, and Verilator, which does, checks neither the ``or``,
``within`` nor ``[->N]`` operators of the bound checkers nor runs the tests'
post-checks, so its runs cannot replace the tests either. Running only some
top-level tests on the small build would save little, since the seven second
seeds of the random mixes took 148 s together on the small build, and the
preemption tests, the longest there, park other blocks with one engine than
with two. The proofs were not split, because ``formal-harq_quiesce`` alone
took 377 s, well below the large build's tests (3,573 s of job time).

The closing ``.ci/run`` of this tree, from a fresh clone with an empty
``HOME`` on the otherwise idle 8-core machine, passed in 1,351 s (22.5
minutes): 423 passed, 0 failed. Its checks took lint 88 s, the design read
10 s, the proofs 567 s, the mutants 526 s (83 rows: 77 killed, three proved
equivalent, two waived and M77 listed), the coverage build 676 s and its
runs 535 s after the tests (99.8% of lines, 4,876 of 4,888, 99.7% of
branches, 2,038 of 2,044, and 82 of 82 cover points), the large build's
tests 1,209 s and the small build's 1,335 s, side by side. That meets the aim
of about half an hour, with every check, cover point and mutant row of the
tree before the cuts above.

Release runs
------------

These were run for release 1.0, on both builds at seed 7.

=============================================  ==========================================================================
run                                            result
=============================================  ==========================================================================
``.ci/run`` from a fresh clone                 187 passed, 0 failed, in about 29 minutes on 8 cores
``make synth BUILD=large``, ``small``          no failing endpoint in either build (table under Synthesis)
``make synth`` of each unit                    no failing endpoint (table in the README)
``make pnr`` and ``make pnr-engine_lanes``     every unit closes, with its equivalence proved and its netlist test passing
``make gates`` on both builds                  ``gates-top_smoke`` and ``gates-top_reset`` pass on both builds (table under Gate-level runs)
=============================================  ==========================================================================

Not run for the release: ``make ber`` and ``make model``. ``make ber`` runs
the bit-exact model, whose decoder has not changed since the losses in the
README were measured, and every engine and top-level test matches the RTL to
that model bit for bit. The HARQ ordering that ``make model`` checks has not
changed since its last run. The top is not laid out whole, and the engine is
laid out at 32 lanes only, as the layout section says.

Runs after release 1.0
----------------------

These were run on the tree that adds 4-bit HARQ storage, the governor, the
per-block status words and the ring index, at seed 7.

=============================================  ==========================================================================
run                                            result
=============================================  ==========================================================================
``.ci/run`` from a fresh clone                 290 passed, 0 failed, in about 47 minutes on 8 cores, with synthesis, layout and trace runs on the same machine; coverage 99.7% of lines and 99.6% of branches, 35 of 35 cover points
``make synth BUILD=large``, ``small``          no failing endpoint; the large build missed the 50 ps margin before buffering with +29.5 ps (Synthesis has the figures of this tree, which meet it)
``make pnr`` of the changed units              ``pud_ldpc_engine`` at 32 lanes, ``pud_cb_sched``, ``pud_crc_deseg``, ``pud_regs``, ``pud_frontend``, ``pud_harq`` and ``pud_uci_rr`` close, each with its equivalence proved and its netlist test passing (table under Layout)
``make trace-release``                         all twelve pairs of traces equal those of the release 1.0 RTL, from 462 transfers (``smoke``, large) to 24,915 (``random_s1``, small)
``make ber-harq``                              the 4-bit loss on two seeds at both sizes (README)
=============================================  ==========================================================================

Not run: ``make ber``, whose decoder has not changed, ``make model``, whose
HARQ ordering has not changed, and ``make gates``. The layout runs of
``pud_cb_sched``, ``pud_regs`` and ``pud_uci_rr`` were made on their own
branches before integration, and the units have not changed since except for
the shared include file's new constants.

Runs after the HARQ combine re-timing
-------------------------------------

The HARQ manager's combine start was re-timed later (HARQ chapter, Combine),
with no change at any port. These runs were made on that tree, at seed 7
unless the row says otherwise.

=============================================  ==========================================================================
run                                            result
=============================================  ==========================================================================
``make test-harq_*``, ``test-harq4_*``         all 28 pass on seeds 7, 1, 2 and 3, and the port traces of the 27 that take ``HARQ_PLUSARGS=+trace=FILE`` equal those of the tree before
``make test-top_*``, large build               ``top_smoke``, ``top_retx_stall`` (0 stall cycles on the retransmission, as before), ``top_same_process``, ``top_rv_sequence``, ``top_reset``, ``top_quiesce``, ``top_h4_rv_bg1``, ``top_h4_rv_bg2``, ``top_h4_same_process``, ``top_h4_same_process_c1``, ``top_h4_retx_stall``, ``top_h4_ack_latency`` and ``top_h4_mixed`` pass
``make test-top_*``, small build               ``top_smoke``, ``top_retx_stall``, ``top_same_process``, ``top_h4_rv_bg2`` and ``top_h4_retx_stall`` pass
``make formal-harq``                           passes to depth 20 in 14 minutes on the shared machine, ``formal-harq_quiesce`` in 18, and ``formal-harq_collision`` fails at step 13 as it must
``make formal-harq_equiv_M37``                 proved, and the same harness fails on M40 as before
``python3 dv/mutants/run.py --only`` (HARQ)    the ten HARQ rows: nine killed, M37 proved equivalent
``make lint``                                  both builds clean
``dv/coverage/run.py --only`` (HARQ benches)   280 of 280 lines and 178 of 178 branches of ``rtl/harq``, 5 of 5 cover points, over the 26 HARQ benches
``make synth``                                 large, small and ``pud_harq`` alone (tables under Synthesis and in the README)
``make pnr-harq``                              closes at WC and BC, equivalence proved, netlist test passed on eight cases of both formats (table under Layout)
``make trace-release``                         all twelve pairs of traces equal those of the release 1.0 RTL, from 462 transfers (``smoke``, large) to 24,915 (``random_s1``, small), the same counts as before
``make trace-release-build``, both builds      with ``TRACE_RELEASE`` set to the commit before the re-timing and ``TRACE_TESTS`` and the ``TRACE_MODEL_`` options set to ``top_h4_rv_bg1``, ``top_h4_retx_train``, ``top_h4_mixed`` and ``top_random_s2`` (whose mix puts about a third of the TBs in 4-bit storage): all eight pairs of traces equal, from 2,273 transfers (``h4_mixed``, large) to 43,615 (``random_s2``, small), with record word 3 left out as in ``make trace-release``
=============================================  ==========================================================================

Not run on this tree: ``make ci``, the whole coverage run, the other units'
layouts, and the top-level tests not named above.

Runs of the closing tree
------------------------

Two changes followed, each with every port cycle kept: the lifting size
registers of each shift network are kept (engine chapter), and CRC and
desegmentation judge LATE from registered TIME and DEADLINE (CRC and
desegmentation chapter). These runs were made on the tree with both, at
seed 7.

=============================================  ==========================================================================
run                                            result
=============================================  ==========================================================================
``.ci/run`` from a fresh clone                 299 passed, 0 failed (``top_retx_train`` and ``top_h4_retx_train_low`` known on the large build, ``engine_gov`` known among the proofs), in about 48 minutes on 8 cores with synthesis and trace runs on the machine for its first half; coverage 99.7% of lines (4071 of 4082) and 99.6% of branches (1620 of 1626), 35 of 35 cover points; mutants 51 killed, M37 and M45 proved, M05 and M22 waived
``make synth BUILD=large``, ``small``          both builds meet 2.5 ns with at least 50 ps before buffering and by the estimate (table under Synthesis)
``make pnr-engine_lanes``                      closes with hold repaired to 40 ps, equivalence proved, netlist test passed (table under Layout)
``make pnr-crc_deseg``                         closes, equivalence proved, netlist test passed, 54 of its governed status beats late as the reference gives (table under Layout)
``make trace-release``                         all twelve pairs of traces equal those of the release 1.0 RTL, from 462 transfers (``smoke``, large) to 24,915 (``random_s1``, small)
engine and CRC tests before CI                 ``engine``, ``engine_random``, ``engine_large``, ``engine_r2``, ``engine_rom``, ``shift``, ``engine_timing``, ``engine_gov`` and ``formal-shift``; ``crc_deseg``, ``regs_top`` and the governor tests that read LATE (``top_gov_record_late``, ``top_gov_write_latency``, ``top_gov_quiesce_mid``, ``top_gov_mid``, ``top_gov_time_jump``) on both builds or the large one, all pass
``python3 dv/mutants/run.py --only M52``       killed, on its moved line
``make lint``                                  both builds clean
=============================================  ==========================================================================

Runs after the split of the long files
--------------------------------------

The three longest RTL files were split along their stages, with no change at
any port and none in any register stage. The front end's calculator became
``pud_fe_calc`` and ``pud_fe_chain``, CRC and desegmentation became
``pud_crc_deseg`` and ``pud_crc_deseg_pack``, and the UCI classifier became
``pud_uci_class``, ``pud_uci_beat`` and ``pud_uci_lanes``. Every register
kept its name, and only its hierarchy changed.

Each split top was proved equal to the same top before the split with Yosys.
Both versions are read and flattened, their memories are mapped to
registers, and the moved signals get their old names back by dropping the new
instance's prefix. ``equiv_make``, then ``equiv_simple -seq 2`` and
``equiv_induct -seq 2``, must prove every signal that the two share by name,
registers and outputs included, and ``equiv_status -assert`` must pass. The
register-file macros of the block word RAM are black boxes, compared at their
pins. A constant changed on purpose in a copy of ``pud_fe_chain`` left four
signals unproved. The equivalence tool does not compare two RTL versions, and
its run of the split front end's routed netlist against the earlier RTL
ended without a result, as ``tools/README.rst`` says. The Yosys proof was a
run of its own against the RTL of the commit before each split and is not
kept as a make target, so the routed netlist proofs of ``make pnr`` and the
tests below are what guard the split RTL from here on.

=============================================  ==========================================================================
run                                            result
=============================================  ==========================================================================
Yosys equivalence, ``pud_fe_calc``             proved, 4,909 signals
Yosys equivalence, ``pud_crc_deseg``           proved, 6,197 signals
Yosys equivalence, ``pud_uci_class``           proved at 16 and at 8 lanes, 16,777 and 9,106 signals
``make lint``, ``make elab``                   both builds clean
unit tests                                     ``frontend``, ``frontend_rate`` (64.0 cycles a job), ``frontend_random``, ``crc_deseg``, ``ingest``, ``ingest_small``, ``ingest_rate``, ``ingest_random``, ``uci_demux``, ``uci_demux_small``, ``uci_demux_random`` and ``mutant_draw`` pass
``make formal-uci_demux``                      both tasks pass, ``class`` to depth 26 and ``route`` to depth 18
top-level tests, large build                   ``top_smoke``, ``top_gov_cbs``, ``top_axi_errors`` and ``top_random_s1`` pass
``make synth`` of the three units              cells and slack before buffering as before the split, except ``pud_frontend``, 30,018 cells and +289.4 ps against 29,976 and +275.7 ps (unit table in the README)
``make pnr`` of the three units                ``pud_frontend``, ``pud_crc_deseg`` and ``pud_uci_demux`` close, each with its equivalence proved and its netlist test passing (table under Layout)
``make trace-release``                         all twelve pairs of traces equal those of the release 1.0 RTL, from 462 transfers (``smoke``, large) to 24,915 (``random_s1``, small), the same counts as before
``dv/coverage/run.py --only`` (six benches)    ``frontend``, ``crc_deseg``, ``ingest``, ``ingest_small``, ``uci_demux`` and ``uci_demux_small`` build and pass with the checkers' moved taps; lines and branches of ``rtl/crc_deseg`` 270 of 270 and 129 of 130, ``rtl/frontend`` 717 of 723 and 250 of 252, ``rtl/ingest`` 604 of 609 and 234 of 236, a partial run that is no coverage result
``python3 dv/mutants/run.py --only``           the 16 rows of ``frontend``, ``crc_deseg`` and ``ingest``: 14 killed, M05 and M22 survive as before and stay waived
=============================================  ==========================================================================

Not run on this tree: ``make ci``, the whole coverage run, ``make synth`` of
the whole top, ``make gates`` and the top-level tests not named above.

Runs of the soft output
-----------------------

The soft output added the scheduler's soft order queue and ``pud_soft_out``,
STAT_SOFT and the soft part of the completion record, and the front end's
SOFT bit. These runs were made at seed 7 on that tree with the engine's soft
copy, soft buffer and packer merged in, except the unit layouts, which ran
on the same scheduler and register RTL before the merge.

=============================================  ==========================================================================
run                                            result
=============================================  ==========================================================================
``make lint``, ``make elab``                   both builds clean
``make test-cb_sched_e1``, ``_e2``             pass; 13 and 12 blocks retired while the soft stream was held
``make test-regs``, ``regs_top``, ``_ulsch``   pass
``make test-frontend``, ``frontend_random``    pass, with SOFT drawn in 30% of the descriptors
``make test-top_smoke``, both builds           pass in 1,367 (large) and 1,673 (small) cycles, as in release 1.0
``make formal-cb_sched``                       all four runs as expected (two proofs pass, two weakened runs fail)
``make formal-sched_equiv_M65``, ``_M64``      M65 proved on both builds; M64 proved with two engines, its one-engine run from reset stopped open after 30 minutes
mutants M63, M66, M67 and M68                  all killed by ``cb_sched_e2`` (``python3 dv/mutants/run.py --only M63 M66 M67 M68 --jobs 2``)
moved rows and M35                             M07, M10 to M13, M32, M34 to M36, M43 and M49 to M51 all killed on their new lines; ``make test-mutant_draw`` passes
``make synth`` of the two units                ``pud_cb_sched`` +497 ps and ``pud_regs`` +188 ps before buffering, +448 ps and +68 ps by the estimate (README)
coverage of three benches alone                ``python3 dv/coverage/run.py --only cb_sched_e1 cb_sched_e2 regs``: every line and branch of ``pud_cb_sched``, ``pud_soft_out``, ``pud_regs`` and ``pud_regs_comp`` hit, 9 of 9 cover points, under Verilator; a partial run, not the coverage figure
``make pnr-cb_sched``, ``make pnr-regs``       both close at WC and BC, equivalence proved, netlist tests passed (table under Layout)
``make trace-release``                         all twelve pairs of traces equal those of the release 1.0 RTL, from 462 transfers (``smoke``, large) to 24,915 (``random_s1``, small), with the engines' soft path merged in
=============================================  ==========================================================================

Not run on this tree: ``make ci``, ``make coverage``, ``make mutants`` as a
whole, the whole-top ``make synth`` and ``make gates``, and the top-level
tests of SOFT jobs, which come with the model's soft output and its tests.

Runs of the engine's soft path
------------------------------

These runs were made at seed 7 on the tree with the engines' soft copy, soft
buffer and packer, after the scheduler's soft order, the soft output and the
model's soft values had been merged in. The synthesis, layout, mutant and
trace runs came before two changes to the packer's comments, which moved
lines but no logic.

=============================================  ==========================================================================
run                                            result
=============================================  ==========================================================================
engine tests                                   ``engine``, ``engine_random``, ``engine_large``, ``engine_r2``, ``engine_rom``, ``engine_timing``, ``engine_gov``, ``shift``, ``engine_soft``, ``engine_soft_gov``, ``engine_soft_rate``, ``engine_pack``, ``engine_pack_rate`` and ``engine_pack_lanes32`` pass; every decision of a block without SOFT falls on the timing table as before
``make trace-release``                         all twelve pairs of traces equal those of the release 1.0 RTL, from 462 transfers (``smoke``, large) to 24,917 (``random_s1``, small)
``make formal-engine_bound``                   ``prove`` passes its 236 steps in 7.6 minutes and ``weak`` fails at step 155 as it must
``make synth SYNTH_TOP=pud_ldpc_engine``       566,820 cells, 607 macros, +146.3 ps before buffering and +209 ps by the estimate (under Synthesis)
``make pnr-engine_lanes``                      closes at WC and BC, equivalence proved, netlist test passed with six SOFT blocks (table under Layout)
``python3 dv/mutants/run.py --only M57 ..``    M57 to M62 killed by ``engine_soft`` (under Mutants)
``dv/coverage/run.py --only engine_pack``      the packer and the soft copy reach 100% of their lines (135) and branches (42) in the packer's bench alone
``make lint``                                  both builds clean
=============================================  ==========================================================================

Runs after the read issue spacing
---------------------------------

The HARQ manager's read issue now spaces its ARs by the beats of each burst
(HARQ chapter, Prefetch), which moves ARs at the HARQ port and what follows
from them, and the retransmission stall tests run at full memory rate and at
70%. These runs were made on that tree before it was merged with the split of
the long files, which touches neither the HARQ manager nor these tests.

=============================================  ==========================================================================
run                                            result
=============================================  ==========================================================================
``make test-top_<test>``, both builds          the ten retransmission stall tests at seeds 7 and 1 (table under Input stall limits): ``top_retx_train`` fails on the large build at both seeds and ``top_retx_train_mem70`` at seed 7, every other one passes
the same tests on the RTL before the spacing   run under this tree's testbench, where ``a_ar_spacing`` fails as it must; at seed 1 the three trains only (table under Input stall limits)
``make test-harq_*``, ``test-harq4_*``         all 28 pass at seeds 7 and 1, ``harq_perf`` and ``harq4_perf`` at 792 lines in 792 cycles on both
top-level tests, large build                   ``top_same_process``, ``top_reset``, ``top_reset_alone``, ``top_axi_errors``, ``top_h4_same_process``, ``top_h4_mixed`` and ``top_random_err_s1`` pass
``make synth SYNTH_TOP=pud_harq``              23,941 cells, +335.8 ps before buffering and +407 ps by the estimate (23,952 cells and +230.7 ps on the RTL before, run the same way)
``make pnr-harq``                              closes at WC and BC, equivalence proved, netlist test passed on eight cases of both formats (table under Layout)
``make trace-release``                         ``smoke`` and ``customer`` equal release 1.0 on both builds. ``rv_sequence``, ``ack_latency``, ``random_s1`` and ``quiesce`` differ on both builds from the first HARQ AR that the spacing delays (ID 1 or 2 of reads that start into an empty reorder buffer), and each passes its own checks
``make formal-harq``                           passes to depth 20 in 27 minutes on the shared machine (10.5 minutes of CPU)
``make formal-harq_quiesce``                   passes to depth 20 in 12 minutes
``make formal-harq_collision``                 fails at step 13 as it must, in 14 seconds
``python3 dv/mutants/run.py --only harq``      the eleven HARQ rows: ten killed, M37 proved equivalent as before
``make lint``                                  both builds clean
after each merge with main, large, seed 7      ``top_h4_retx_train_low_mem70`` (0, 266, 265), ``top_retx_train`` (0, 2, 42, a known issue) stall as before the merges, and ``top_smoke`` passes after the first
=============================================  ==========================================================================

Not run on this tree: ``make ci``, the coverage run, ``make model``, the HARQ
unit tests at seeds 2 and 3, and the top-level tests other than those named
above and the six of ``make trace-release``.

Runs of the soft verification
-----------------------------

The model's soft output, the soft checks of the top-level testbench and the
``top_soft_*`` tests were run at seed 7 on the tree above with them merged
in. The tests' cases and checks are under Top-level tests and Soft output
checks.

=============================================  ==========================================================================
run                                            result
=============================================  ==========================================================================
``make test-model``                            pass
18 ``top_soft_*`` and 2 mixes, large build     all 20 pass. ``top_soft_stall`` first failed on the scheduler checker's retire bound, which did not yet leave out a block's wait for its engine's soft buffer, and passed once that fix was merged. ``top_random_soft_err_s1`` first failed in the post-check, which wrongly expected a syndrome stop in the mix, and passed once the test stopped expecting one. The other 16 ran before that merge, which also changed the scheduler and the soft output
the same 20 tests, small build                 all 20 pass, after the merge
``make test-top_throughput_soft``              pass, 2.115 Gb/s over the 8 TBs after the first, as ``top_throughput`` without SOFT
``make test-top_soft_rate``                    4.243 Gb/s, between the engine chapter's 4.248 (792 port cycles a block) and the test's limit of 4.237 (at most 794 cycles a packet)
sign check against py3gpp                      56 syndrome-stopped blocks on each build, no sign outside the model's list differs, and every block's list of changed positions is empty
``make trace-smoke`` and two more, small       ``smoke``, ``quiesce`` and ``random_s1`` traces equal (626, 4,027 and 24,917 transfers), with the release top wrapped in the present port list
coverage of the 11 soft benches alone          ``python3 dv/coverage/run.py --only`` with the 11 ``top_soft_*`` rows of ``benches.tsv``: all 12 soft cover points hit. The 14 points missed are the unit checkers' that only other benches reach, so this partial run is no coverage figure
existing tests on the new testbench            ``top_smoke`` (both builds), ``top_quiesce`` (large) and ``regs_top`` (small) pass
model vectors of existing tests                the vectors of ``top_smoke``, ``top_rv3_filler``, ``top_gov_past`` and ``top_part1``, the mix of seed 1, and the mix of seed 2 with ``--axi-errors --gov-mix`` are byte for byte those of the model before SOFT
=============================================  ==========================================================================

Not run for the soft verification: ``make ci``, ``make coverage`` over every
bench (so no line and branch figure with the soft path), ``make
trace-release`` in full, ``make gates`` with the soft port in the reset
bench, and the model's ``make ber`` runs, which SOFT does not change.

Runs of the merged tree
-----------------------

These runs were made at seed 7 on the tree that joins the split files, the
HARQ read pacing, the governor's lemma proof, the soft output and the CI
changes, on 8 cores with no other work on the machine.

=============================================  ==========================================================================
run                                            result
=============================================  ==========================================================================
``.ci/run`` from a fresh clone, empty HOME     lint (139 s), the design read (15 s), the twelve proof jobs (2,074 s, ``harq_quiesce`` longest at 1,654 s), the mutants (819 s), the large build's 184 tests (2,058 s: 182 passed, ``top_retx_train`` and ``top_retx_train_mem70`` known) and the small build's 102 build-dependent tests (2,153 s, all passed). The coverage models then failed to build the engine bench, whose plusarg test inside a ``wait`` Verilator could not compile, and the run was stopped there
coverage on the same build folder              after that bench was fixed, ``dv/coverage/run.py --stage run --tests-done`` at 6 jobs rebuilt the two engine models and ran all 95 benches in 495 s: 99.7% of lines (4,231 of 4,242), 99.6% of branches (1,678 of 1,684), 51 of 51 cover points
``make test-engine``, ``engine_soft``          pass with the fixed bench under the simulator
second ``.ci/run``, fresh clone, empty HOME    on the tree with that fix: lint (137 s), the design read, the proofs (1,785 s), the mutants (706 s) and the coverage models (845 s) passed, the small build's 102 tests passed (1,937 s), and the large build's tests (1,949 s) passed but for the two known and ``engine_pack``, whose case file ``engine_pack_rate`` rewrote while both ran at once. The two tests now write files of their own and pass side by side. Coverage's run stage had not ended when this was written
mutants                                        67 rows: 62 killed, M37 and M65 proved equivalent, M05 and M22 waived, M64 a listed survivor (known issues). M45, proved equivalent before, is now killed by ``engine_gov`` through the governor checker's new lemma twins
``make synth BUILD=large``                     1,521,544 cells, 1,690 macros, +90.9 ps before buffering and +81 ps by the estimate
``make synth BUILD=small``                     907,679 cells, 1,083 macros, +68.0 ps before buffering and +139 ps by the estimate
``make trace-release``                         all twelve pairs of traces equal those of the release 1.0 RTL with the HARQ read pacing applied (``dv/trace/harq_read_pacing.patch``), run before the merge of the soft tests and the CI changes, which touch no RTL
=============================================  ==========================================================================

The whole ``make ci`` has therefore not run in one piece on this tree. Its
checks took 36 minutes before coverage, so a whole run takes longer than
that, above the aim of half an hour (known issues). Not run on this tree: ``make gates``,
``make ber`` and ``make model``.

Runs of the merged preemption tree
----------------------------------

These runs were made on the tree that joins the five units' parts of
preemption, with the scheduler's URGENT count wired to the HARQ manager, at
seed 7 unless a row says otherwise. Most of them shared the machine with the
other checks.

=============================================  ==========================================================================
run                                            result
=============================================  ==========================================================================
``make trace-release``                         all sixteen pairs of traces (eight tests, both builds) equal those of the release 1.0 RTL, on the final RTL; the testbench now takes the park slot size from the interface chapter, because the release comparison compiles it against the release's definitions
``make synth BUILD=large``                     1,552,397 cells, 1,696 macros, +90.9 ps before buffering (a UCI staging address, as before), +29 ps by the layout estimate (an engine channel buffer path); the estimate misses its aim (known issues)
``make synth BUILD=small``                     941,776 cells, 1,089 macros, +77.3 ps before buffering (the HARQ combine's park copy address), +79 ps by the estimate
earlier whole-top runs of this tree            -198.6 ps before buffering on the HARQ read issue's address, then -90.0 ps (large) on the register file's record pick and -122.9 ps (small) on the front end's catch-up count, each fixed as the later rows of this table describe; the estimate's worst path was an engine or HARQ path at +15, +27, +150 and +37 ps in the other runs, with the engine RTL unchanged
``make pnr-regs``                              closes at WC (+897.0 / +72.1 ps) and BC (+1183.8 / +9.1 ps), 27,460 routed cells, equivalence proved, netlist test passed, on the final RTL
``make pnr-frontend``                          closes at WC (+430.9 / +23.4 ps) and BC (+1030.7 / +6.5 ps), 48,824 synthesized and 75,366 routed cells, 5 macros, equivalence proved, netlist tests of the main and the URGENT vectors passed, on the final RTL
``make pnr-harq``                              closes at WC (+114.1 / +18.1 ps) and BC (+1014.8 / +7.6 ps), 37,932 synthesized and 74,608 routed cells, 25 macros, equivalence proved, all ten netlist cases passed (two of them parking), on the final RTL
``make test-top_preempt``, seeds 7 and 1       pass on both builds (README)
preemption tests on the final RTL              ``top_preempt_quiesce`` and ``_quiesce_tid`` (both builds), ``_p3``, ``_rejected``, ``_two_urgent``, ``top_preempt`` and ``top_random_urgent_axi_s1`` (large) pass after the last RTL changes; every other preemption test passed on the merged tree before them
``make test-frontend_urgent``, seeds 7, 1, 2   pass with the catch-up of block records under quiesce; at seed 7 the bench's quiesce meets commands taken ahead of their block records, which the checker's earlier rule rejected
``make test-regs``, ``regs_top``, ``_ulsch``   pass with the record pick formed side by side (``regs_top`` on both builds)
HARQ parking tests                             the eleven ``harq_park*`` and ``harq4_park`` tests pass with the registered slot lookup of the resume read issue
``make test-mutant_draw``                      passes after the rows whose lines moved were moved
mutants touched by the last RTL changes        M12, M13, M34 to M36, M74, M78 and M80 all killed (``python3 dv/mutants/run.py --only ...``); M69 to M76 and M79 were killed and M77 survived on the merged tree before those changes
``top_random_gov_s1``, ``_s2``, ``crc_deseg``  pass when run again alone (large, small and large); in the fresh-clone run below they failed with truncated logs while the disk was full
``.ci/run`` from a fresh clone, empty HOME     started on the final RTL while eight other build folders still filled the disk, which ran out 20 minutes in, so the run does not count: its log was lost and it closed on 0 passed, 1 failed. What it left: lint and the design read passed; all thirteen proof jobs proved (``harq_quiesce`` longest at 2,287 s, ``harq_park`` 200 s, ``cb_sched`` with its preemption run 952 s); the large build's tests gave 215 passes and the two known failures, the small build's 131 passes, and every other test either failed on a log truncated by the full disk (``crc_deseg``, ``top_random_gov_s2``, which pass when run again alone) or was cut off at that moment with no result (the scheduler and common benches, ``top_random_gov_s1``, ``top_same_process``, ``top_stall_csi2``, ``top_throughput``); the coverage build and the mutant run stopped with no space left on device. Coverage and the whole mutant table have therefore not run on this tree, and neither has a whole CI run
=============================================  ==========================================================================

Runs of the scheduler's preemption
----------------------------------

The scheduler's part of preemption added ``pud_cb_decide`` (park decisions,
the pbit and lord streams, resumed commands and the park and resume events)
and ``m_dec_tid``. The other units still tie their preemption ports off, so at
the top level no job is URGENT. These runs were made at seed 7 unless a row
says otherwise.

=============================================  ==========================================================================
run                                            result
=============================================  ==========================================================================
``make lint``, ``make elab``                   both builds clean before ``urgent_pending``; with it, lint reports the output's missing pin in ``pud_top`` (Verilator PINMISSING) until the top connects it to the HARQ manager, and elab stays clean
``make test-cb_sched_e1``, ``_e2``             pass, also at seeds 1, 2 and 3
``make test-cb_sched_preempt_e1``, ``_e2``     pass, also at seeds 1, 2 and 3; at seed 7 on two engines 16 URGENT jobs and 56 URGENT blocks, 250 blocks parked and 239 resumed (the rest were lost to the reset and the quiesce cases), 12,239 cycles of HARQ4 blocks waiting for the park ring
scheduler bench traces without ``+preempt``    equal, cycle for cycle, with this design and with the scheduler before it, at seeds 7 and 1 on one and two engines, at seed 3 with ``+ungoverned`` on two and ``+nosoft`` on one (no make target, as above)
``make trace-release``                         all sixteen pairs of traces (eight tests, both builds, with main's two smallest lifting sizes) equal those of the release 1.0 RTL, from 219 transfers to 24,923 (``random_s1``, small), on the final RTL with ``urgent_pending``
``make formal-cb_sched``                       all six runs as expected on the final RTL: the ungoverned proof (401 s) and the preemption proof (229 s) pass unbounded, the governed run passes to 24 steps (334 s), and the three weakened runs fail at step 9
``make formal-sched_equiv_M65``                M65 still proved equal with one and with two engines
``make synth SYNTH_TOP=pud_cb_sched``          5,042 cells, +421.2 ps before buffering and +142 ps by the layout estimate (``SYNTH_F=rtl/sched/sched.f``), after the counts' neighbours were formed ahead of the dispatch nets (before that, +54.8 ps and +21 ps)
``make pnr-cb_sched``                          closes at WC (+303.9 ps setup, +30.4 ps hold) and BC (+898.2, +9.6), every net routed, no router DRC violation, equivalence proved, both netlist tests (with and without ``+preempt``) pass; layout 104 s on three cores, with ``urgent_pending`` (table under Layout)
coverage of the four scheduler benches         ``python3 dv/coverage/run.py --only cb_sched_e1 cb_sched_e2 cb_sched_preempt_e1 cb_sched_preempt_e2``: every line and branch of ``pud_cb_decide``, ``pud_cb_sched`` and ``pud_soft_out`` hit, 10 of 10 cover points, under Verilator; a partial run, not the coverage figure
mutants M69 to M72                             drawn over the new lines and committed before the run, all killed by ``cb_sched_preempt_e2``; the moved rows M10, M11 and M49 to M51 killed again, M65 proved equal again (Mutants, below)
faults planted by hand                         ten one-line faults of ``pud_cb_decide`` and of the retire queue's TID, each on a copy, all caught by the bench of ``make test-cb_sched_preempt_e2`` or its checkers (park rule, resume order, ring compare, lord data, quiesce, decided head, park event, TID, ring give-back, URGENT count); not mutant rows, because rows are drawn by the script
=============================================  ==========================================================================

Three more runs were made on local merges of this tree with the other units'
preemption RTL and the top-level preemption tests, which are not on this
tree, so they say only that this scheduler works with those versions. With
the HARQ manager's parking merged in and ``urgent_pending`` wired to it,
``make trace-release TRACE_TESTS="bg1_z2 bg2_z3 smoke random_s1"`` gave
equal traces on both builds (219 to 24,923 transfers). With every unit's
preemption merged, ``make test-top_preempt_p1`` passed on the large build
(9 blocks parked and resumed, every block and soft value against the model),
and ``make test-top_preempt`` passed on both builds. On the large build the
URGENT job's status beat left 20,450 cycles after its post against a bound of
30,938 (1.84 T_blk to spare), and 48,747 cycles without URGENT (3.13 T_blk
over). On the small build it left after 37,605 cycles against 48,953 (2.00
T_blk to spare), and after 94,227 without URGENT (7.96 T_blk over). Each
record followed its status beat by 4 cycles. On the large build
``top_preempt_two_urgent``, ``_backlog``, ``_reset``, ``_combine``,
``_harq4`` and ``_p3`` passed there too. In ``top_preempt_quiesce`` the
scheduler was idle with its parked blocks dropped while the quiesce waited on
another unit, and no scheduler fault was seen in ``top_preempt_ring_full``.

Not run on this tree: ``make ci``, ``make coverage`` as a whole, ``make
mutants`` as a whole, the whole-top ``make synth`` and ``make gates``, and
any top-level test of URGENT jobs, which needs the front end, the HARQ
manager and CRC and desegmentation.

Runs of the resume hold
-----------------------

The HARQ manager's ``resume_hold`` and the longer split of its read IDs
close the stop of the line stream at the start of parking (preemption
chapter, HARQ manager). These runs were made on that RTL at seed 7 unless a
row says otherwise.

=============================================  ==========================================================================
run                                            result
=============================================  ==========================================================================
``make lint``, ``make elab``                   both builds pass
``make test-harq_*``, seeds 7 and 1            all 40 HARQ unit tests pass on each seed with the count's range assertion, ``harq_park_late`` among them with resumes held for 1,005 and 1,012 cycles; ``harq_park_late``, ``harq_park``, ``harq4_park`` and ``harq_park_big`` also pass at seeds 2 and 3
``harq_park_late`` with the hold tied low      on a copy of the tree, at seeds 7 and 1: the cycle watchdog ends the run after 16 of 436 lines, the first burst of the parked block's resume read, and the memory misses the later write-backs
``make test-cb_sched*``                        the four scheduler benches pass, the two with ``+preempt`` also at seed 1; at seed 7 on two engines 1,077 cycles of held resumes and 70 resumes past the hold at a ring wait
``make formal-cb_sched``                       all six runs as expected, the hold free in the preemption proof: the ungoverned proof passes in 92 s and the preemption proof in 58 s of process time, the governed run passes to 24 steps, and the three weakened runs fail at step 9
``make formal-harq``                           passes to depth 20 in 678 s (314 s of process time)
``make formal-harq_park``                      passes to depth 16 (100 s)
``make formal-harq_quiesce``                   passes to depth 20 in 595 s (439 s of process time)
``make mutants`` with ``--only``               M81 killed by ``harq_park_late``; the rows whose lines moved (M10, M11, M42, M49 to M51, M56, M64, M65, M69 to M72, M74 to M76) killed again, M65 proved equal again and M64 still listed (``dv/mutants/run.py --only``)
``top_preempt*``, ``top_random_urgent*``       all 30 pass on both builds; ``top_preempt`` gives the same latencies as before (20,450 and 37,605 cycles)
``make trace-release``                         all sixteen traces (eight tests, both builds) equal those of the release 1.0 RTL, from 225 to 24,935 transfers
hold in the random parking tests               never raised: ``harq_park``, ``_ooo``, ``_restart`` and ``harq4_park`` at seed 7 with ``HARQ_PLUSARGS=+expect_hold`` fail on that check alone, so only ``harq_park_late`` reaches the case
``make synth BUILD=large``                     before the reorder slots compared both candidate IDs: worst slack -29.8 ps before buffering (an LLR input port to the ingest's state FIFO), the prefetch pointer to the reorder slots +12.6 ps, +70 ps by the layout estimate; after it: +90.9 ps before buffering (a UCI rate recovery macro address), no HARQ endpoint among the worst, +50 ps by the estimate (the quiesce register to the count of parked blocks without their lord bit)
HARQ bench traces after the slot compare       the eight traces of ``harq_r1``, ``harq_random``, ``harq4_random``, ``harq_perf``, ``harq_park``, ``harq4_park``, ``harq_park_late`` and ``harq_park_big`` equal line for line before and after; the 40 HARQ unit tests pass at seeds 7 and 1, ``formal-harq_park`` passes again, and M42, M56 and M81 are killed again; ``make lint``, ``make elab`` and ``make trace-release`` (all sixteen traces equal) pass again, and ``top_preempt``, ``top_preempt_harq4``, ``top_random_urgent_s1`` and ``top_smoke`` pass again on both builds with the same latencies (the other proofs and runs above were made before this change)
HARQ bench traces without parking              ``+trace`` of ``harq_r1``, ``harq_random``, ``harq4_random`` and ``harq_perf`` at seed 7 equal, line for line, with this RTL and the RTL before it, each with its own bench (no make target)
=============================================  ==========================================================================

Runs of the reset and port timing
---------------------------------

The reset lost its false path and is now timed as an input with the budget of
every other port, at the whole top as in the unit layouts. After the clock
tree each unit layout refers its port delays to the clock pin of its median
register and only then repairs setup and hold (Layout, below). With the reset
timed, the large build missed the clock before buffering from ``rst_n``
through the reset-gated park and resume handshakes into the HARQ manager's
count of parked blocks without their lord bit. That count is now the
difference of two up counters of parks and resumes, which gives the same read
ID split in every cycle. The park copy address of the HARQ combine then
missed the clock in the same build, and its first-line choice now follows
the add. These runs were made at seed 7 on the tree that
joins this work with the front end's, the register file's, the HARQ
manager's and the proofs' fixes. Each layout excerpt in ``tools/`` names the
commit of its RTL.

=============================================  ==========================================================================
run                                            result
=============================================  ==========================================================================
``make pnr``, ``make pnr-engine_lanes``        all ten units close at WC and BC, every net routed, no router DRC violation, equivalence proved, every netlist test passed (tables under Layout)
``make pnr-ingest``, ``make pnr-uci_demux``    the netlist tests first failed 31 and 42 checks on vectors that the reference had written before the ingest's close changed, and pass on vectors made again, which the rule now does whenever the reference changes
``make synth BUILD=large``                     1,558,787 cells, -0.08 ps before buffering (total -1.2 ps) on 16 reset paths into job field registers of CRC and desegmentation's pack stage (``u_crc_deseg.u_pack.a_reg`` and its neighbours), so that build missed the clock; +27 ps by the layout estimate, on a reset path into a UCI rate recovery's LLR slice. Before the park copy address change the same build had -27.0 ps on that address and +131.6 ps on its worst reset path, and with the up and down park counts -47.3 ps, then -104.4 ps, from the reset into the HARQ manager's unresumed count
``make synth BUILD=small``                     953,005 cells, +90.9 ps before buffering (a UCI rate recovery staging address) and +172.2 ps on the worst reset path, +6 ps by the layout estimate on a reset path into the demultiplexer's plan credit register, no failing endpoint
``make test-harq_*``                           all 40 HARQ unit tests pass, ``harq_random_init`` included, with the two park and resume counters and the park copy address change
``make test-top_preempt``, large build         passes with both HARQ changes
=============================================  ==========================================================================

``make lint`` passes on both builds. Not run on this tree: ``make test`` in
full, ``make elab``, ``make formal``, ``make mutants``, ``make coverage``, ``make gates`` and
``make trace-release``.

Runs of the review fixes
------------------------

The front end's new descriptor checks, the register file's records, the
resume hold, the proofs and the reset and port timing were joined on one
tree, followed by one more change that takes the reset out of the UCI
router's credit flag. These runs were made on the joined tree at seed 7.

=============================================  ==========================================================================
run                                            result
=============================================  ==========================================================================
``top_preempt_quiesce``, ``_tid``              pass on both builds before the joins: 9 blocks parked and resumed, the quiesce completes 2,715 and 1,875 cycles after the request on the large build
``top_ack_latency_2seg``                       63 cycles (large), 57 (small)
``make test`` of 21 tests, both builds         the 13 directed and random tests of empty symbols, short polar classes, quiesced UCI packets and jobs without payload, ``top_soft_stall``, ``top_retx_train_fixed``, ``top_smoke``, ``top_quiesce_uci``, ``frontend``, ``regs``, ``uci_rr_quiesce`` and ``ingest`` pass on both builds after the front end's, the register file's and the testbench's changes were joined
``make test`` of 49 tests, large build         the 44 HARQ and scheduler unit tests, ``top_preempt``, ``_harq4``, ``_quiesce_tid``, ``top_random_urgent_s1`` and ``top_smoke`` pass after the resume hold and the HARQ timing changes were joined; the five top-level tests also pass on the small build
``make lint``                                  passes on both builds after every join
``make mutants``                               84 rows before the credit flag change (which no row names): 78 killed, M37, M64 and M65 proved equivalent, M05 and M22 waived, M77 the listed survivor
``make pnr-harq``                              closes on the joined RTL: 57,836 routed cells, WC +607.4 / +18.8 ps, BC +1245.6 / +0.8 ps, equivalence proved, netlist tests passed
``make pnr-uci_demux``                         closes after the credit flag change: 75,463 routed cells, WC +887.0 / +57.1 ps, BC +1202.3 / +7.4 ps, equivalence proved, netlist test passed
``make synth BUILD=large``                     -88.5 ps before buffering before the credit flag change (reset paths through the flag into the demultiplexer's beat allowance, total -125.0 ps), +11 ps by the estimate; after it +86.3 ps before buffering and +4 ps by the estimate
``make synth BUILD=small``                     +41.5 ps before buffering and +13 ps by the estimate before the credit flag change; after it -105.6 ps before buffering on one UCI rate recovery's fold rotation and +18 ps by the estimate, the same in a second run (known issues)
``make test`` after the credit flag change     ``ingest``, ``ingest_small``, ``ingest_rate``, ``ingest_random``, the three ``uci_demux`` benches and ten top-level tests pass on the large build, seven top-level tests on the small build
``make trace-release``                         every trace of the eight tests on both builds equals the release 1.0 RTL's, after the credit flag change
=============================================  ==========================================================================

Not run on this tree by hand: ``make gates`` and ``make formal`` as a whole
(the proofs of the changed units ran on their own branches, as their
sections say). The closing ``.ci/run`` is given under Check times.

Runs of the whole-top timing mends
----------------------------------

Whole-top synthesis of the small build missed the clock before buffering on
one UCI rate recovery's fold rotation, and both builds' layout estimates had
fallen to +18 and +4 ps. The fold, the flush's read addresses, and the
paths that a reset-gated handshake puts in front of wide enables and adders
in every unit were re-timed without moving a port event (Synthesis, below).
These runs were made at seed 7. The fold, HARQ, front-end, register file,
CRC, ingest, scheduler and demultiplexer changes were each made and checked
on a branch of their own before the joins.

=================================================  ==========================================================================
run                                                result
=================================================  ==========================================================================
``make synth BUILD=large``                         1,554,400 cells, +150.1 ps before buffering (a UCI rate recovery triangle's lane start), +48 ps by the layout estimate (TIME into an engine stop unit), 7 reset probe endpoints below 80 ps
``make synth BUILD=small``                         955,085 cells, +68.7 ps before buffering (the completion FIFO's head into its next entry), +69 ps by the layout estimate (an engine soft packer's fill level to its gap distance), 166 reset probe endpoints below 80 ps
``make synth``, other trees                        the joined tree before the second round gave +157.6 and +56 ps (large) and +122.1 and +85 ps (small) before buffering and by the estimate; two rewrites of the soft packer's step, each forming the packer's next state for all four choices of take, gave -146.0 and +8 ps, then +56.1 and +4 ps (large), and +43.8 and +127 ps, then +163.0 and +48 ps (small), so neither was kept
``make pnr``, ``make pnr-engine_lanes``            every unit laid out again on its final RTL, because the common FIFO and register slice changed too: every net routed, no router DRC violation, no negative slack at WC or BC, equivalence proved, netlist tests passed (tables under Layout)
``make trace-release TRACE_RELEASE=2a94b68``       with ``TRACE_EXACT=1``, all 34 traces (17 tests, both builds) of this tree, of each first-round branch and of the first join equal those of the RTL before the mends in every field, from 225 to 63,942 transfers; the same run on that RTL against itself passes, and fails on a copy with ``irq`` one cycle late and on a copy with a two-beat FIFO behind the HARQ-ACK and CSI part 1 outputs
``make test``, large build                         258 passed on the joined tree before the second round of mends; the affected unit tests and 4 to 10 top-level tests on both builds passed on each branch after it
``make equiv-<unit> EQUIV_BASE=2a94b68``           the common FIFO (four depth and width sets) and register slice (three widths) proved equal without a bound, with data compared while valid; the register file, CRC and desegmentation, ingest, front end, HARQ manager, scheduler and the fold and flush of the UCI rate recovery bounded at 4 to 11 cycles after reset (small build widths, RAM wrappers cut alike), no difference; the whole UCI rate recovery gave no result; a fault planted in a copy of the CRC pack stage fails two cycles after reset
``make formal-harq*``                              ``harq`` (1,108 s), ``harq_quiesce`` (1,258 s), ``harq_park`` and ``harq_equiv_M37`` pass and ``harq_collision`` fails at step 13 as it must, on the HARQ manager's final RTL
``make gates``                                     passes on both builds, on the netlists of the synthesis table (Gate-level runs)
``make mutants``                                   83 rows (M39 left with its line): 77 killed, M37, M64 and M65 proved equivalent, M05 and M22 waived, M77 listed
``make lint``, ``make test-mutant_draw``           pass
=================================================  ==========================================================================

``make equiv-<unit>`` builds one comparison circuit of a unit at this tree
and at ``EQUIV_BASE``, forces reset in the first cycle, leaves it free
after that, and compares every output in every later cycle, a data output
only while its valid is high in either design, because the common FIFO and
register slice now present other data while empty. RAM wrappers are cut
alike in both designs, their writes and reads compared while enabled and
their read data a shared free input. The equivalence tool of the layout
flow could not pair the registers even of identical register-file RTL
(undecided after 888 s), so this check runs on SymbiYosys. It exits 0 only
on a proof without a bound.

Unit tests
----------

===============================  ================================================================
tests                            scope
===============================  ================================================================
``common``                       FIFO, skid buffer and both RAM wrappers (flop and macro form) against references, reset in traffic
``common_power``                 FIFOs of depth 3, 5 and 6 and both RAM wrappers from states that only a power-up without reset gives: every read pointer, address and row register value reads a stored word, and a pointer past the end steps back to entry 0
``ingest``, ``ingest_small``     every framing case, descrambling against py3gpp's PRBS, leftover beats after reset and after an early ``tlast``, quiesce
``ingest_rate``, ``_small``      back-to-back jobs of one-beat symbols with no stall at any symbol start (R11)
``ingest_random``                the ingest from a random register state
``uci_demux``, ``_small``        routing of every class, 1- and 2-bit HARQ-ACK on reserved REs, the 120-RE case (S3), two hops, part-1 pass (R6), UCI-only jobs
``uci_demux_random``             the demultiplexer from a random register state
``uci_rr_*``                     every payload class, N from 32 to 1024, E below, at and above N, T mod 16 of 0 and 15, two segments, reset, quiesce, 8 lanes, the latency of the dense case (S1, R4), and the segment buffer layout for every N and run start
``ulsch_rr_large``, ``_small``   every Qm and rv, limited Ncb, A = 8048 with F = 376, rv 3 through fillers, Zc = 15 (R10), against py3gpp's rate recovery
``ulsch_rr_rate_qm*``            full-rate intake at 16 lanes for Qm of 1, 2, 4, 6 and 8, with at most 1, 2, 4, 1 and 2 stall cycles a block
``harq_*``                       back-to-back jobs on one process (R1), out-of-order returns, error responses, stray beats, reset with and without the memory reset (R8), quiesce, backpressure, throughput, random start
``harq_write_wait``              one-line write bursts that find the write issue empty, so a command waits for its line
``harq_tail``                    blocks that end inside their last line, on regions that hold old values there, combining or not and with the last line touched or not
``harq4_*``                      4-bit storage: new and combining blocks with half lines untouched, every length of the last burst up to the region end, 8-bit and 4-bit blocks mixed with out-of-order returns, error responses on R and B, reset with and without the memory reset, quiesce, backpressure, a full write line queue, blocks that end inside their last line, throughput
``engine``, ``engine_random``    14 blocks of both graphs, Zc 2 to 384, early stop on and off, backpressure, from reset and from a random state
``engine_large``                 the largest Zc of every set, heavy backpressure, quiesce
``engine_r2``                    a schedule with same-column writes one and two cycles apart (R2)
``engine_rom``                   the three committed ROM modules equal a fresh generation
``engine_timing``                every row count of both graphs with two iterations, each decision at ``T_DEC + i T_ITER`` cycles from the block's time stamp as the interface chapter's table gives them, and the committed table equal to a fresh run of its generator
``engine_gov``                   governed blocks under the testbench's own TIME, which wraps and jumps ahead, with deadlines far ahead, already past and in between, MIN_ITER equal to ITER_LIMIT, and a backstop stop, checked against the reference, and ``start_eta`` in every cycle against the rule of the engine chapter
``engine_soft``                  16 blocks of both graphs and every set index, 14 with SOFT, fillers, N_ref limits, syndrome, CRC and limit stops, every soft line against ``engine_ref.py`` with the soft stream held 60% of the time
``engine_soft_gov``              the ``engine_gov`` blocks with SOFT, so cap and deadline stops, each packet against the image of the iteration the block reports
``engine_soft_rate``             five BG1 Zc = 384 SOFT blocks that stop after one iteration, packets at most 867 cycles apart
``engine_pack``, ``_rate``       the soft buffer and packer alone over every lifting size of both graphs, F from 0 to several columns, N_ref limits, against the HARQ image layout walked from the circular buffer, with a held and an always ready stream (a packet of Zc a multiple of 32 from 64 up within its lines and two cycles)
``engine_pack_lanes32``          the same at 32 lanes, one bank
``shift``                        every shift for 12 lifting sizes at 384 lanes
``frontend``                     160 random and edge descriptors and 35 directed ones (symbol records with NRE = 0, polar classes one LLR below and at ``K + n_PC``) against a reference and py3gpp's segmentation, every rejection reason, HARQ4, GOV and CBS with the governor's floor check, T_ITER per block, the ring index over a wrapping ring, and an error response on a first beat
``frontend_iter_rom``            the committed T_ITER ROM equals a fresh generation
``frontend_rate``                64 short jobs at 400 cycles of read latency, cycles per job (limit 128), rejections and AXI errors among them, quiesce with four reads outstanding
``frontend_random``              the rate run from a random register state of the front end
``regs``                         every register, RW1C, the meeting cases of the interface chapter, ignored writes to read-only, unmapped and unaligned offsets, the ring indices after RING_SIZE and ENABLE writes, FIFO full, quiesce, TIME against the testbench's own count (write, a read meeting a write, wrap, reset), the governor counters with STAT_CLEAR meeting an increment, word 3 of every record, STAT_SOFT with the record of a job with SOFT waiting for its soft report, and preemption: the park ring registers and their lock, STAT_PREEMPT, STAT_PARKED and STAT_RESUMED from events, PREEMPTED and NO_PREEMPT, URGENT records ahead of older jobs at exact cycles, with the FIFO full, across the slot wrap and under quiesce, and a random run of 410 jobs against the record rules
``frontend_urgent``              160 descriptors with URGENT jobs, each NO_PREEMPT rule and the same bases 16 jobs apart, slots freed out of order, and park events from a scheduler model with every rcmd and rblk record against the block's first ecmd and hblk record, quiesce and reset with records owed
``cb_sched_e1``, ``_e2``         one and two engines finishing out of order, in-order retirement, every dispatch against the engine choice rules with governed blocks by ``start_eta``, stop reasons and CAPPED in the retirement report, the two-engine review case (L1), soft packets in block order under random backpressure and gaps, blocks retiring while the soft stream is held, quiesce with a soft packet open, the soft reports, and idle in the first cycle after each reset
``cb_sched_preempt_*``           the same bench with URGENT and HARQ4 jobs, urgent pulses, parks, resumed commands in park order from a front end stand-in, lines in lord order from a HARQ stand-in, a park ring of two slots and stalled decision streams: every pbit, lord bit and dispatch against the park rules from the counts before the edge, TID on every beat, retirement in the order sent, review case P1, a HARQ4 job behind a one-slot ring, reset with blocks parked and quiesce with blocks parked
``crc_deseg``                    83 jobs with C up to 12, bit errors, reset in a packet, quiesce, against py3gpp's CRCs; block status words, DL_STOPS and EARLY_STOPS per stop reason, CAPPED and MIN_CAP, and LATE at the status beat's transfer under backpressure, at, just before and after the deadline, across the wrap of TIME and half its range away (the unit's share of L2 and L3); then URGENT jobs (TID 1) of one and many blocks between the blocks of jobs without URGENT, CBS and GOV on both sides, each TID's packets checked on their own, a reset and quiesce windows with both TIDs open
``model``                        the model against py3gpp, the model's decoders, the schedule search and the BLER statistics
``mutant_draw``                  the mutant draw's operator list, and every row of the mutant table against the tree (below, under Mutants)
===============================  ================================================================

Top-level tests
---------------

The top-level testbench (``dv/tb/``) reads the vectors that ``model/pusch.py``
writes, programs the ring through AXI4-Lite, serves descriptors and the HARQ
buffer from an AXI memory model with random latency up to 400 cycles and
out-of-order read returns (or, with ``+mem_fixed=LATENCY``, a HARQ memory
that returns each burst whole and in AR order at that latency, ready on a
fixed pattern of ``+mem_ready_pct`` cycles in 100), drives the LLR stream,
and compares every output
stream, every completion record and the final HARQ image with the model bit
for bit. A cycle watchdog ends a hung run as a failure. Word 3 of every
record is also checked against the ring slot in which the testbench posted
the descriptor, and its bits 31 to 16 must be 0 for a job without GOV.

=============================  ======================================================================
test                           case
=============================  ======================================================================
``top_smoke``                  BG2 Zc = 52 with all three UCI classes
``top_customer``               the requirements' example command
``top_bg1_z2``                 smallest BG1 lifting size
``top_bg2_z3``                 smallest BG2 lifting size that PUSCH reaches (BG2 cannot segment to Zc = 2)
``top_bg2_z384``               largest BG2 lifting size
``top_rv_sequence``            four combined transmissions with rv 0, 2, 3, 1 (R7)
``top_rv3_filler``             rv 3 wrapping through the filler bits
``top_qm_change``              a retransmission at a different modulation order
``top_same_process``           three jobs on one HARQ process, new then combine (R1)
``top_ack2_hop``               a 2-bit HARQ-ACK puncturing data on a hop boundary
``top_part1``                  a part-1 pass
``top_low_snr_bg1``            blocks near the BLER knee, where stale reads show in the decoded bits
``top_low_snr_bg2``            the same at BG2
``top_reset``                  reset while HARQ reads are outstanding, with the memory reset too (R8)
``top_quiesce``                quiesce while HARQ reads are outstanding, STATUS.QUIESCED within 200,000 cycles, aborted packets and records, then reset and a bit-exact rerun. Every beat under the quiesce is compared with the model's packet as a prefix, and each ABORT record with its own job (below)
``top_quiesce_uci``            the same with UCI-only jobs, quiesced after 20 LLR beats
``top_ack_latency``            polar HARQ-ACK with N = 1024, T = 47 under HARQ reads, limit 64 cycles (R4)
``top_ack_backpressure``       the jobs of ``top_ack_latency`` with CSI part 1, CSI part 2 and TB ready 5% of the time and HARQ-ACK always ready, limit 64 cycles, so backpressure on the other streams never holds back the HARQ-ACK of accepted beats
``top_retx_stall``             retransmission at E = 12672 behind a new transmission at full memory rate, input stall of the retransmission held to the keep-up limit (R5, see Input stall limits)
``top_throughput``             large build, 9 jobs of two BG1 Zc = 384 blocks, every row, 8 full iterations, measured over the 8 TBs after the first, limit 2.0 Gb/s
``top_random_init``            the whole design from a random register state
``top_random_s1`` to ``s3``    48 jobs each of the model's random mix on seeds 1 to 3 (about a third of the TBs in 4-bit storage), with backpressure and latencies drawn from the seed, every statistics counter checked, and every HARQ-ACK latency held to 64 cycles with that stream always ready
``top_axi_errors``             a new transmission that loses one write burst to DECERR and gets SLVERR on another, its retransmission reading that burst back with a DECERR and an SLVERR read, and a descriptor read that fails on two beats ahead of a clean job
``top_random_err_s1``          the mix of ``top_random_s1`` with AXI error responses drawn on other jobs (``--axi-errors``): SLVERR and DECERR on descriptor beats (the first beat included, on every second failing descriptor read), HARQ read lines and HARQ write bursts, with the records, IRQ_STATUS, the statistics counters, the HARQ addresses and the final HARQ image checked
``top_random_err_s2``          the same on the mix of ``top_random_s2``
``top_short_jobs``             large build, 40 back-to-back UCI-only and one-PRB UL-SCH jobs behind a descriptor latency of exactly 400 cycles, limit 128 cycles a job at the LLR input (not run on the small build, whose stream stalls mostly inside these jobs, so the figure there does not measure the front end)
``regs_top``                   the register-level view of a job mix, including a rejected descriptor
``regs_top_ulsch``             UL-SCH jobs with a read error and late B responses, so the record waits for the HARQ report (Q4)
``top_ack_latency_bpsk``       polar HARQ-ACK of 151 bits at pi/2-BPSK with one layer (E = 7089), where the demultiplexer runs at half rate, limit 64 cycles, the second job reading HARQ
``top_random_s6``              the random mix of seed 6, where a combining job finds a region last written for a longer block, so the old values past Ncb - F under its last line must be written back as 0
``top_ack2_hop_edge``          a 2-bit HARQ-ACK on reserved REs in the symbols either side of the hop boundary (4 symbols, 2 layers, 16QAM), so it punctures UL-SCH on both sides
``top_ring_wrap``              40 short jobs through a ring of 5 descriptors that software refills after each pop, so the ring wraps 8 times and RING_TAIL moves while fetches are in flight
``top_comp_full``              40 short jobs with the completion FIFO left full for 4,000 cycles: COMP_LEVEL and STAT_JOBS must stay at 16, then every record and output as the model says
``top_quiesce_full``           the jobs of ``top_comp_full``, quiesced while the completion FIFO is full with jobs in flight, and left unpopped for 4,000 cycles: STATUS.QUIESCED must stay clear and COMP_LEVEL at 16, then the records are popped, the quiesce completes, and the rerun after reset matches the model
``top_quiesce_stall``          as ``top_quiesce``, with every output stream stalled for 20,000 cycles after the request: STATUS.QUIESCED must stay clear until the streams resume, and the cut packets then close with ABORT
``top_reset_alone``            24 jobs, quiesce with HARQ reads outstanding while the LLR source pauses, then a reset of the block alone: the memories and the LLR source run on, the rest of the open job and a stray beat on each response channel are offered from the first cycle after it, and the rerun and every counter must match the model
``top_desc_first_beat``        a part-1 pass whose descriptor read fails on its first beat (SLVERR), then its full job, then a second pair whose part-1 read fails on beat 0 (DECERR) and beat 9: both failed records carry TAG = 0 and PART1 = 0 with DESC_AXI, and the good jobs after them run as the model says
``top_stall_tb``               40 jobs, ``m_axis_tb`` held not ready for 20,000 cycles from the 500th LLR beat: the LLR input must stop before the job-start beat of the job 16 places after the oldest job held back, and within the buffers of the units behind the stream as the interface chapter adds them up (``dv/tb/stall_bound.py``), stay stopped for the second half of the stall, and every output must then match the model, with HARQ-ACK within 64 cycles throughout
``top_stall_csi2``             the same with ``m_axis_csi2`` held
``top_stall_ack2``             the same with ``m_axis_ack`` held and a 2-bit HARQ-ACK, whose latency is not checked while its own stream is held
``top_stall_csi1_rm``          the same with ``m_axis_csi1`` held and an 8-bit Reed-Muller CSI part 1, with HARQ-ACK within 64 cycles throughout
``top_h4_rv_bg1``              4-bit storage, BG1 Zc = 384 at 16QAM, a new transmission and three combining ones with rv 0, 2, 3, 1, every statistics counter checked
``top_h4_rv_bg2``              the same sequence at BG2 Zc = 20, QPSK near the BLER knee
``top_h4_qm_change``           4-bit storage, a retransmission at a different modulation order (the jobs of ``top_qm_change``)
``top_h4_same_process``        4-bit storage, a new transmission of three BG1 Zc = 288 blocks and its combining retransmission back to back on one process
``top_h4_same_process_c1``     the same with one BG2 Zc = 52 block
``top_h4_mixed``               8-bit and 4-bit processes interleaved in one run, six jobs on two processes, new then combining twice
``top_h4_wrong_format``        a 4-bit combine of a region that an 8-bit job wrote: the wrong soft values that the interface chapter implies, no error flag and no hang
``top_h4_ack_latency``         the jobs of ``top_ack_latency`` in 4-bit storage, HARQ-ACK limit 64 cycles with 4-bit HARQ reads in flight
``top_h4_retx_stall``          4-bit retransmission at BG1 Zc = 384 and E = 12672, half of Ncb - F, input stall held to the limit of ``top_retx_stall`` (L4)
``top_h4_retx_train``          four 4-bit combining retransmissions at E = 12672 back to back on four processes, input stall of each job after the first held to the keep-up limit (L4)
``top_h4_retx_train_low``      the same train at E = 8448, below (Ncb - F) / 2, where on the large build each job from the third on also waits 264 cycles for a code-block buffer of the rate recovery (L4)
``top_retx_train``             the train of ``top_h4_retx_train`` in 8-bit storage, at the threshold under the random memory, so every check but the stall limit, with the stalls printed
``top_*retx*_mem70``           each of the five tests above with the memory ready 70% of the time on R, W and B, held to the limits of the keep-up figure at that rate (``top_retx_train_mem70``, at the threshold of that rate, with its stalls printed only)
``top_*retx*_fixed``           each of the five tests above against the fixed memory (each burst whole, in AR order, 400 cycles after its AR, one beat a cycle), held to the full-rate limits
``top_*retx*_fixed70``         the same with the fixed memory ready 7 cycles in 10, held to the limits at 70%
``top_*retx_train_margin``     the 8-bit and 4-bit trains under the random memory at full rate at E = 13392, 5.7% above the threshold, held to the keep-up limits
``top_*_margin_mem70``         the same at 70%, the 8-bit train at E = 19032 (5.1% above its threshold of 18112) and the 4-bit one at E = 13392
``top_gov_cbs``                CBS alone on a TB of three BG1 blocks near the BLER knee: every data beat, per-block status word and record as the model says, with ``t`` checked by the post-check
``top_gov_far``                GOV with a deadline far ahead: exactly the ungoverned result, every cap ITER_LIMIT
``top_gov_past``               GOV with a deadline already past: every block runs exactly MIN_ITER iterations (or fewer on an early stop), LATE set, all predicted by the model outright
``top_gov_past_no_cbs``        the same without CBS, so only the records, the TB status and the counters show the governor
``top_gov_mid``                deadlines near the middle of the caps, at least one cap strictly between MIN_ITER and ITER_LIMIT and one stop on a cap
``top_gov_mid_no_es``          the same with both early stops off
``top_gov_min_is_limit``       MIN_ITER equal to ITER_LIMIT (4), so every cap is 4 whatever the deadline
``top_gov_time_wrap``          TIME written to 0xFFFFC000 before the first job, so the run crosses the 32-bit wrap, and to 0x7FFFE000 between the second and third job while the LLR source waits
``top_gov_time_jump``          two governed TBs of four blocks, TIME moved on by 20,000 once the first TB beat has left, while later blocks decode with caps granted before, so they stop on the backstop (at least one deadline stop required)
``top_gov_c1``                 four governed one-block TBs (BG2, Zc = 52) with ES_SYN clear, where some blocks must stop on CRC
``top_gov_c8``                 a governed TB of eight BG1 blocks, n from 4 (large) or 8 (small) down to 1, with ES_CRC clear, where some blocks must stop on the syndrome
``top_gov_uci_only``           UCI-only jobs with GOV and CBS: no TB packet, never LATE, CAPPED and MIN_CAP 0
``top_gov_part1``              a part-1 pass with GOV and CBS, then its full job
``top_gov_reset``              the jobs of ``top_reset`` with GOV and CBS, reset while HARQ reads are outstanding and governed blocks decode
``top_gov_quiesce``            the same with a quiesce ahead of the reset, the records and TB packets under it checked as in ``top_gov_quiesce_mid``
``top_gov_quiesce_mid``        the quiesce of ``top_gov_quiesce`` with deadlines near the middle of the caps: every record and TB packet of the quiesced run replayed, and LATE, CAPPED and MIN_CAP of the aborted records checked (below)
``top_gov_behind_long``        a governed TB behind an ungoverned TB of three blocks at 30 iterations (L1); on the large build the governed job's first block must start before the busy engine's block decides
``top_gov_write_latency``      a governed BG2 new transmission with every HARQ response 400 cycles late and the TB stream always ready: its status beat must leave by DEADLINE and less than 600 cycles ahead of it, and the record must not carry LATE (L2). The cycle in which the record entered the FIFO is bounded and printed against DEADLINE (below)
``top_gov_record_late``        the job of ``top_gov_write_latency`` with every HARQ response 2,000 cycles late, so its record must enter the FIFO after DEADLINE while its status beat leaves by it, and must not carry LATE (L2)
``top_gov_time_back``          the jobs of ``top_gov_time_jump`` with TIME written 3,000 cycles back once the first TB beat has left, so that later loads share their TIME with earlier cycles of their own window (at least one such block required)
``top_gov_half``               28 governed one-block BG2 jobs at 4 rows, posted one at a time, each with DEADLINE set at posting half the TIME range behind the testbench's TIME and swept in 16-cycle steps, so the backstop stops blocks with no TIME write (at least one deadline stop and one block that a backstop fed with ``t`` would stop otherwise)
``top_random_gov_s*``          the mixes of ``top_random_s1`` and ``_s2`` with GOV, CBS, MIN_ITER and a deadline drawn for every job
``top_governor``               the overload figure (below), a governed and an ungoverned run of one train
``top_soft_bg1_z2``            SOFT at the smallest BG1 lifting size, ES_CRC clear so the block stops on its syndrome and its signs are checked against py3gpp
``top_soft_bg2_z3``            the same at the smallest BG2 lifting size that PUSCH reaches
``top_soft_bg1_z384``          SOFT on a TB of two BG1 Zc = 384 blocks near the knee, stopping on the syndrome after several iterations
``top_soft_bg2_z384``          SOFT at BG2 Zc = 384, 16QAM on two layers, stopping on the syndrome
``top_soft_fillers``           the jobs of ``top_rv3_filler`` with SOFT (F = 376, rv 3 combining through the fillers), stopping on the syndrome
``top_soft_nref``              an N_ref limit of 1,500 bits at BG2 Zc = 104 (Ncb = 1,500 of N = 5,200), rv 0 then rv 2 combining, stopping on the syndrome
``top_soft_stop_syndrome``     three one-block TBs at BG2 Zc = 20 near the knee, ES_CRC clear, every block stopping on the syndrome after several iterations
``top_soft_stop_crc``          three BG1 Zc = 28 TBs with ES_SYN clear, every block stopping on its CRC, so the soft values are an iteration younger than the TB
``top_soft_stop_limit``        two BG2 Zc = 36 TBs at ITER_LIMIT 4 with both early stops clear, where no write of a next iteration may appear in the soft values
``top_soft_gov_cap``           two governed BG1 Zc = 44 TBs with a deadline already past, every block capped at MIN_ITER = 2 of ITER_LIMIT 8, so the soft values carry the early writes of iteration 2
``top_soft_gov_deadline``      the jobs of ``top_gov_time_jump`` with SOFT: TIME moves on by 20,000 after the first TB beat and later blocks stop on the backstop; their soft packets are replayed at the iterations their status words report
``top_soft_combine``           the four transmissions of ``top_rv_sequence`` with SOFT on each
``top_soft_harq4``             four transmissions at BG2 Zc = 60 in 4-bit storage with SOFT, so the soft values follow the expanded 4-bit combine
``top_soft_cbs``               SOFT and CBS on a TB of three BG1 Zc = 288 blocks, with the governor's post-check
``top_soft_alternate``         six new transmissions at BG2 Zc = 52 with SOFT on every second job, so the jobs without SOFT must leave the soft stream idle
``top_soft_stall``             40 one-block jobs with SOFT, ``m_axis_soft`` held not ready for 20,000 cycles from the 500th LLR beat: the input must stop within the places of a held soft stream (``dv/tb/stall_bound.py --stream soft``) and before the job-start beat 16 jobs after the oldest held job, and stay stopped for the second half of the hold, HARQ-ACK within 64 cycles throughout, and every soft value must then leave in order
``top_soft_quiesce``           the jobs of ``top_reset`` with SOFT, the soft stream ready 10% of the time, quiesced while a soft packet is open: the packet closes with ABORT and its job's record carries ABORT, then a reset and a bit-exact rerun
``top_soft_reset``             the same with a reset instead of the quiesce, while a soft packet is open, with the memories reset too and the soft sink ready in the first cycle after it
``top_random_soft_s1``         the mix of ``top_random_s1`` with SOFT on about half of the jobs (``--soft-share 0.5``), from a generator of its own, so the jobs, errors and rates are those of ``top_random_s1``
``top_random_soft_err_s1``     the same on the mix of ``top_random_err_s1``
``top_throughput_soft``        the run of ``top_throughput`` with SOFT on every job, limit 2.0 Gb/s (large build only)
``top_soft_rate``              the SOFT rate with early stops on the large build: 9 jobs of two BG1 Zc = 384 blocks at 9,828 LLRs a block, each block stopping on its CRC after two iterations, so the soft port limits, against the engine chapter's at most 794 port cycles a packet (limit 4.237 Gb/s of TB bits; 792 cycles would give 4.248)
``top_preempt``                the preemption target on both builds: a copy of the URGENT job U (one BG1 Zc = 384 block, 16QAM, two layers, rate 0.5) alone on an idle block for T_alone, then L (16 such blocks at Es/N0 -2 dB, ITER_LIMIT 25, every block at the limit) and U posted together. U's status beat within T_in + 2 T_blk + T_alone of its post, its record within 400 cycles of that beat, L preempted and at least 9 blocks parked, then the same three jobs without URGENT, which must miss the bound by more than 3 T_blk (Preemption checks)
``top_preempt_p1``             review row P1: L as above and an URGENT job of one block posted once 6,000 LLR beats of L are in, both with SOFT, so every block's TAG, index and soft values are compared, and L must be preempted
``top_preempt_p3``             review row P3: L, an URGENT one-block job posted at L's LLR beat 3,000, and an URGENT rv 2 retransmission of one block, combining over the old contents of its own process, posted once the first one's record has been popped, under the cycle watchdog, with L preempted and reads of L's regions (resume reads, since L does not combine) outstanding together with the retransmission's combine reads
``top_preempt_quiesce``        L of 12 blocks and URGENT U (Preemption errors and mixes), quiesced at U's first LLR beat with L's blocks parked: L's record carries ABORT, STATUS.QUIESCED within 200,000 cycles, then reset and a bit-exact rerun that parks
``top_preempt_quiesce_h4``     the same with L in HARQ4, quiesced at the first write to the park ring
``top_preempt_quiesce_tid``    the quiesce of ``top_preempt_quiesce_h4`` set at U's first TB beat, while the CRC unit holds L's context suspended
``top_preempt_reset``          L and U reset at U's first LLR beat with the memories, a register read taken in the first cycle after it, then a bit-exact rerun that parks
``top_preempt_reset_h4``       the same with L in HARQ4, reset at the first write to the park ring
``top_preempt_resume_err``     SLVERR on a resume read of L11's region, with SOFT on L: HARQ_AXI on L, every output, soft value and counter as the model says otherwise, at least 4 blocks parked
``top_preempt_park_read``      DECERR on a read of park slot 0, L in HARQ4 with SOFT
``top_preempt_park_write``     SLVERR on a write to park slot 1, L in HARQ4
``top_preempt_ring_full``      L, U and a HARQ4 job X of 4 blocks behind U, against a park ring of 2 slots: X parks behind L's parked blocks, both slots in use at once and at least 3 blocks through the ring, every output as the model says
``top_preempt_region``         U on L's HARQ process: NO_PREEMPT, TID 0, nothing parked
``top_preempt_region_pair``    U behind a job on L's process: the same
``top_preempt_region_h4``      L's 12 HARQ4 blocks ahead of U with PARK_BLOCKS 0: the same
``top_preempt_ring_short``     the same with PARK_BLOCKS 4
``top_preempt_combine``        U with COMBINE (rv 2) over old contents of its own region
``top_preempt_harq4``          U in HARQ4 behind an 8-bit L
``top_preempt_part1``          L and U each with a part-1 pass, all four URGENT where U's are: U's part-1 record ahead of L's
``top_preempt_uci_only``       an URGENT UCI-only job behind L: nothing parks, its record ahead of L's
``top_preempt_rejected``       an URGENT job with a wrong MAGIC behind L: DESC record ahead of L's, nothing parks
``top_preempt_two_urgent``     L, U1, a job X without URGENT, U2: at least 5 blocks parked, U2's record ahead of X's
``top_preempt_pin``            L combining over old contents at ITER_LIMIT 25, U and a new transmission X of 12 blocks on L's process: X parks behind L's parked blocks and its write-backs must wait for their pins (X's input stalls 20,093 cycles on the large build), so L's resume reads return L's values
``top_preempt_backlog``        L of 18 blocks and U: at least 9 blocks parked, more than the HARQ manager's block table holds
``top_preempt_gov``            L and U with GOV, CBS and deadlines near the middle, with the governor's post-check
``top_preempt_cbs``            L and U with CBS, with the governor's post-check
``top_random_urgent_s1``       the random mix of seed 1 with URGENT on an eighth of the jobs (``--urgent-share 0.125``), each TB on a region of its own, required to park (``+min_parked=1``)
``top_random_urgent_s2``       the same on seed 2
``top_random_urgent_axi_*``     the same two mixes with AXI error responses, cut back to those whose outcome does not depend on which blocks park
``top_empty_symbol0``          a job whose symbol record 0 has NRE = 0 (DMRS set), then an ordinary job: the first is rejected with DESC and its beats drained, the second runs as the model says, every counter checked
``top_empty_symbol1``          the same with the empty record at symbol 1
``top_empty_symbol2``          the same with the empty record at symbol 2
``top_short_polar``            a 246-bit polar CSI part 1 on one LLR, and an ordinary job whose O_CSI1 equals its G_CSI1, both rejected with DESC, then the ordinary job as sent
``top_no_payload_frame``       a job with A = 0 and no UCI whose last beat has a short ``tkeep``, then two ordinary jobs: FRAME in its record and in STAT_FRAME_ERR
``top_urgent_overtake``        a TB with a 30-bit CSI part 2, whose stream is held until one record has been taken, then an URGENT UCI-only job, whose record must come first, with no unit event after either record
``top_quiesce_drop_ack``       a UCI-only job with a 300-bit polar HARQ-ACK on G = 2000, quiesced 3 cycles after its last LLR beat, before its packet starts: no packet, ABORT in the record, then reset and a bit-exact rerun
``top_quiesce_drop_csi1``      the same with CSI part 1
``top_quiesce_drop_csi2``      the same with CSI part 2, behind a TB that has left whole
``top_quiesce_cut_ack``        the HARQ-ACK job with its stream ready 10% of the time, quiesced once two of its 32 beats have left: the packet closes with ABORT, and so does the record
``top_quiesce_held_csi2``      two jobs with a TB and a 300-bit CSI part 2 each, ``m_axis_csi2`` held from the start, quiesced once both TB packets and write-backs are done, then released: both records carry ABORT
``top_random_reject_urgent``   the random mix of ``--seed`` with URGENT on an eighth of the jobs and four jobs rejected for an empty symbol record or a short polar class (``--shape-rejects 4``)
``top_random_reject_short``    the same on the short profile with URGENT on three jobs in ten, so many URGENT jobs are UCI-only
=============================  ======================================================================

Under every quiesce, a record without ABORT must belong to a job whose UCI
packets all left whole. The sinks count the packets of each tag that closed
without ABORT, and the check runs once STATUS.QUIESCED is set and no output
packet is open, because a last beat that waits in an output register still
leaves whole.

Each corner case and test obligation of the requirements maps to these tests.
A case marked as partly covered says what is left.

=================================================  ===============================================================================
obligation                                         tests
=================================================  ===============================================================================
smallest and largest lifting sizes, both graphs    ``top_bg1_z2``, ``top_customer`` and ``top_throughput`` (BG1 Zc = 384), ``top_bg2_z3``, ``top_bg2_z384``. Partly at the top level: BG2 at Zc = 2 cannot come from a PUSCH TB and runs in ``engine`` only
rv 3 wrapping through filler bits                  ``top_rv3_filler`` (A = 8048, F = 376, k0 = 21504 of Ncb = 25344, E = 24336, so the pass wraps and crosses the fillers), ``ulsch_rr_large``
2-bit HARQ-ACK puncturing data on a hop boundary   ``top_ack2_hop`` (the first symbol after each hop's DMRS), ``top_ack2_hop_edge`` (the symbols either side of the boundary), ``uci_demux``
retransmission at a different modulation order     ``top_qm_change`` (QPSK, then 16QAM combining), and the random mixes, which draw Qm for every transmission
reset while HARQ reads are outstanding             ``top_reset`` (memories reset too), ``top_quiesce``, ``top_quiesce_stall`` and ``top_reset_alone`` (quiesce first), ``harq_reset_keep``, ``harq_reset_mem``, ``harq4_reset_keep``, ``harq4_reset_mem``
reset of the block alone                           ``top_reset_alone`` at the top level, and every unit's own reset case. The block has one reset, so there is no other reset to test alone
reset in mid-traffic                               ``top_reset``, ``top_quiesce``, ``top_quiesce_uci``, ``top_reset_alone``, and the reset cases of ``common``, ``ingest``, ``ulsch_rr_*``, ``crc_deseg``, ``regs`` and ``harq_*``
access in the first cycle after reset              every top-level test (a register read is offered in the first cycle after each reset), ``top_reset_alone`` (also an LLR beat and a stray beat on the descriptor R, HARQ R and HARQ B channels), and the unit benches of ``regs``, ``ingest``, ``ulsch_rr``, ``crc_deseg``, ``cb_sched``, ``harq``, ``uci_rr``, ``frontend`` and ``common``
backpressure                                       every top-level test (random ready on every output and memory channel, LLR gaps, HARQ latency up to 400 cycles with reordered returns), with the rates drawn from the seed in ``top_random_s*``, a stream held not ready for 20,000 cycles in ``top_stall_tb``, ``top_stall_csi2``, ``top_stall_ack2`` and ``top_stall_csi1_rm``, and ``harq_backpressure`` and ``engine_large``
errors                                             ``top_random_s*`` (rejected descriptors, framing errors, HARQ read errors), ``top_random_err_s*`` and ``top_axi_errors`` (SLVERR and DECERR on descriptor beats, HARQ reads and HARQ writes), ``regs_top``, ``regs_top_ulsch``, ``top_reset_alone`` (strays), ``frontend``, ``ingest``, ``harq_error``, ``harq_stray``
random initial state                               ``top_random_init``, ``ingest_random``, ``uci_demux_random``, ``harq_random_init``, ``engine_random``, ``frontend_random``
assertions on                                      every simulation, unit and top level, binds the checkers of ``dv/checkers/``, and a failed assertion fails the run
=================================================  ===============================================================================

Soft output checks
~~~~~~~~~~~~~~~~~~

Every test that carries SOFT compares each beat of ``m_axis_soft`` with the
model, the 256 data bits (zeros past ``Ncb - F`` included), ``tuser`` and
``tlast``, in packet order, with the soft stream ready 70% of the time unless
a test sets otherwise. ``+check_stats`` compares STAT_SOFT with the model's
count of whole packets, and every run with ``+check_stats`` and no SOFT job
must read STAT_SOFT as 0. When a record is read, every soft packet of its job
must already have been taken whole. A soft transfer offered in reset fails
the run, and the soft sink keeps ``tready`` high through a reset, so a
transfer can be offered in the first cycle after it.

``dv/tb/soft_check.py`` then works on the run's own soft beats. For every
block that stopped on a clean syndrome it encodes the decoded block with
py3gpp (``nrLDPCEncode``, or its encoder core with the right set index at
BG2 up to Zc = 64, as the model's tests do) and requires every non-zero soft
value to have the sign of the code bit at its circular-buffer position,
except at the positions that the model lists as changed after the syndrome
window closed. It prints the count of those positions and how many of them
differ from the code word, and fails when no syndrome-stopped block was
checked in a test that expects one. Blocks whose iterations the run decides
(the deadline stops of ``top_soft_gov_deadline``) are replayed by the model
at the ITERS of their status words and compared value by value.

Each whole soft packet sets one cover point for its block's stop reason and
one for the lifting-size set of its Zc, 12 in all, in the top-level
testbench. The coverage benches ``top_soft_*`` reach the four stop reasons
(syndrome in ``stop_syndrome``, CRC in ``stop_crc``, the limit or a cap in
``stop_limit`` and ``gov_cap``, the deadline in ``gov_deadline``) and the
eight sets (Zc = 2, 384, 20, 28, 36, 44, 104 and 60).

Preemption checks
~~~~~~~~~~~~~~~~~

Runs with URGENT jobs compare every output with the model as other runs do,
but take no order or time from the design. The TB stream is taken apart by
``m_axis_tb_tid``, each packet must go on the TID that the model gives its
job and each TID must keep ring order. Completion records are matched by
RING_INDEX, and the records of jobs served without URGENT must keep ring
order among themselves. PREEMPTED is checked by rule (only on a job without
URGENT with code blocks and a job served as URGENT among the 15 behind it),
STAT_PREEMPT must equal the records with PREEMPTED, and STAT_PARKED must lie
between STAT_PREEMPT and their code blocks and equal STAT_RESUMED. Soft
packets are matched by TAG and block index and keep block order within a
job. ``dv/tb/README.rst`` gives the rules in full.

``top_preempt`` measures the target. T_in and T_blk of the long job come
from the interface chapter's constants through the model, T_alone from the
same URGENT job run alone on the idle block just before, and each job's
post time is the response to its RING_TAIL write. The record's entry into
the FIFO is taken at the next rise of ``irq`` after the status beat, which
the test makes unambiguous by popping every earlier record first.

On the RTL from before the units' preemption, which serves every URGENT job
as one without it, ``top_preempt`` and ``top_preempt_p1`` fail at seed 7 on
the large build, as they must: the URGENT packets go on TID 0, no record
carries PREEMPTED, STAT_PARKED stays 0 against the 9 that ``top_preempt``
needs, the status beat misses the bound by 3.13 T_blk, and the first record
after the post is not the URGENT job's. Every value still matched the model
there.

Runs on the merged tree with every unit's part of preemption:

==================================================  ==============================================================================
run                                                 result
==================================================  ==============================================================================
``make test-top_preempt``, seed 7                   pass on both builds, figures in the interface chapter (Preemption latency). 13 of 16 blocks parked (large), 14 (small)
``make test-top_preempt``, seed 1                   pass on both builds: 20,489 cycles against a bound of 30,940 (large), 37,621 against 48,955 (small), each record 4 cycles after its status beat, and without URGENT 48,753 and 94,308 (3.13 and 7.98 T_blk over the bound)
``make test-top_preempt_p1``, seeds 7 and 2         pass on both builds, 9 blocks parked at both seeds on the large build and 12 on the small one, 17 soft packets each
``make test-top_preempt_p3``, seeds 7 and 2         pass on both builds: 11 parked with resume and combine reads together for 1,475 and 1,271 cycles (large), 13 parked with 899 and 883 cycles (small)
``make test-top_random_urgent_s1``, ``_axi_s1``     pass on the large build with these checks, 26 and 24 records with PREEMPTED
``make test-top_random_urgent_s2``                  pass on the small build
earlier top-level tests, seed 7                     ``top_smoke``, ``top_quiesce`` and ``top_soft_quiesce`` pass on both builds with the testbench's changes, and ``top_random_s1``, ``top_stall_tb``, ``top_ring_wrap``, ``top_gov_mid`` and ``top_reset_alone`` on the large build
==================================================  ==============================================================================

Not run with the testbench's changes: the other top-level tests, ``make
coverage`` and ``make trace-release``. The testbench programs PARK_BASE and
PARK_BLOCKS only in runs with URGENT jobs, and the trace also carries
``m_axis_tb_tid``, which the release wrapper ties to 0.

What these checks leave open:

* The model gives NO_PREEMPT only where the run decides it (model chapter,
  Preemption). Elsewhere the record bit may be either value, provided it
  agrees with the TID of the job's TB packet. For an URGENT job without code
  blocks nothing ties it down.
* PREEMPTED and STAT_PARKED are checked by rule and range, not by value, so
  a design that parks one block fewer than it should, or marks the wrong one
  of two candidate jobs, passes as long as the rules hold.
* The order of records of jobs served as URGENT among themselves is not
  checked, since the specification states it for TB packets only.

Preemption errors and mixes
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The error and mode-change tests share one pair of jobs. A long job L of 12
BG1 blocks at Zc = 384 (64QAM on two layers, rate 0.8 and N_ref 12,000, so
375 lines and about 660 LLR beats a block on the large build) is followed at
once by an URGENT job U of one block. U is fetched while L's first blocks
still fill the engines' command queues and the scheduler's route queue (4),
so at least L8 to L11 park on both builds and a run takes about 10,000
cycles. Each test names the least STAT_PARKED it must read, or at most 0 for
the cases served without preemption, so none passes without parking.
``dv/tb/README.rst`` gives the plusargs.

Besides the checks of every URGENT run, ``dv/tb/tb_preempt.svh`` follows the
park ring at the HARQ port in every run: slots are opened in rotation, a
slot is never written again until every line written to it has come back,
never read before its writes are answered, and every slot is read back by
the end. A HARQ4 block that waits for a slot cannot be seen at the ports,
so ``top_preempt_ring_full`` shows the full ring by both slots holding a
block at once and the rest of its effect by every output matching the model.

The model knows nothing of resume reads or the park ring, so the error tests
inject their faults from the testbench, on transfers that the test fixes
rather than timing: a line of the region of L11, which always parks, read
after L's write-back (L is a new transmission, so that read can only be the
resume read), the first read of a line of park slot 0 and the first write
of a burst of park slot 1. The testbench sets HARQ_AXI in L's expected
record and adds one to the expected STAT_AXI_ERR. L's lines from 332 on are
0 in every block, because the transmission reaches only 10,608 of its
12,000 positions, and the failing lines lie there, so the zeros that the
design must use leave the decoder input as the model has it. An error beat
carries random data, and L has SOFT in both read tests, so a resumed block
that used that data would show in its soft values.

The random mixes with URGENT draw it on an eighth of the jobs, from a
generator of their own, only where the model can be sure that the job
overtakes: no job from the 15 ahead of it, which may be in flight, up to
the job itself has a job of its own region within the 15 before it, and the
HARQ4 code blocks of those 15 fit in the park ring of 16 slots. So
every URGENT job with code blocks goes on TID 1 without NO_PREEMPT. Each TB
and each UCI-only draw gets a region of its own, and a job inside such a
window retransmits only a TB whose last job lies more than 15 places back.
Which blocks park is left to timing, and a resume read reads a parked 8-bit
block's region again, so the errors of these mixes are cut back: a failing
HARQ read stays only where every earlier job of its TB is URGENT or has no
blocks, and a DECERR write on an 8-bit job that can park becomes SLVERR, so
the resume reads back what the model wrote. The mixes must park at least
one block.

At seed 7 every one of these tests passes on both builds. The quiesce
tests hung until the HARQ manager stopped a resume read at a quiesce, so
that it reaches idle with parked 8-bit blocks. The long job parks 9 of
its 12 blocks on the large build and 10 on the small one, and
``top_preempt_backlog`` parks 15 of 18 on the large build and 16 on the small one. The mixes (48
jobs each) park these blocks, each HARQ-ACK within 64 cycles:

=================================  =====  ===========  ===========  ================  ==============
make target                        build  URGENT jobs  STAT_PARKED  park ring blocks  worst HARQ-ACK
=================================  =====  ===========  ===========  ================  ==============
``test-top_random_urgent_s1``      large  7            28           10                58 cycles
``test-top_random_urgent_s2``      large  5            36           13                54 cycles
``test-top_random_urgent_axi_s1``  large  7            26           10                58 cycles
``test-top_random_urgent_axi_s2``  large  5            32           13                52 cycles
``test-top_random_urgent_s1``      small  7            33           13                52 cycles
``test-top_random_urgent_s2``      small  5            37           14                53 cycles
``test-top_random_urgent_axi_s1``  small  7            31           13                52 cycles
``test-top_random_urgent_axi_s2``  small  5            34           14                52 cycles
=================================  =====  ===========  ===========  ================  ==============

What these tests leave open:

* The failing lines of the injected read errors hold 0, so a design that
  marked the job but passed the line's old value on cannot be told from one
  that used zeros. A line with values would need the model to know which
  block resumes, which depends on timing.
* A DECERR park write is not tested. The memory then keeps the slot's old
  contents, which the interface chapter leaves undefined, and the resumed
  block decodes them.
* In the 8-bit quiesce and reset tests the ports do not show which blocks
  have parked at the reset point, only that U's first beat has been taken.
  The HARQ4 variants reset at the first park write.
* The random mixes have no NO_PREEMPT case and fewer HARQ read errors than
  the mixes without URGENT (the directed ``top_preempt_region*`` tests
  cover the three NO_PREEMPT rules).

Input stall limits
~~~~~~~~~~~~~~~~~~

The retransmission tests hold every job after the first to a limit of its
own (``+stall_jobs``, ``+max_stalls``). A job's stall is the number of
cycles in which the LLR input holds a beat of that job valid while
``tready`` is low. The first job is not checked, because its stall includes
the first descriptor fetch, which the memory model sets. Each test runs at
full memory rate (``+mem_ready_pct=100``), and its ``_mem70`` variant at the
testbench memory's default of 70% ready on R, W and B.

A limit is the wait that the keep-up figure of the interface chapter (HARQ
soft buffer) gives at the test's memory rate, plus an allowance. A block's
combine takes ``max(NLINES, M / p)`` cycles, where M is the number of memory
lines it reads or writes and p the memory's rate, and its input takes
``E / LLR_LANES`` cycles. The UL-SCH rate recovery has two code-block
buffers, and a block claims one only once the readout of the block two
ahead of it has ended. In a back-to-back train of equal jobs the second job
therefore does not wait, and the third and every later one wait for the
difference when the combine is the longer. At BG1 Zc = 384 (792 lines):

=====================  ======  ======  ===========  ===================  ===================
case                   E       rate    combine      large: input, wait   small: input, wait
=====================  ======  ======  ===========  ===================  ===================
8-bit                  12672   100%    792          792, 0               1584, 0
8-bit                  12672   70%     1132         792, 340             1584, 0
4-bit                  12672   either  792          792, 0               1584, 0
4-bit                  8448    either  792          528, 264             1056, 0
=====================  ======  ======  ===========  ===================  ===================

The allowance is the sum of the extra drain cycles of a block that the
UL-SCH rate recovery chapter lists, each of which ends up as an input stall
cycle: one for the group that holds the block boundary, at most one split
run a row for each pass through the circular buffer, ``Qm - ceil(Qm s / 16)``
for a short last group of ``s`` symbols, and one a job to load its
parameters. Every job of these tests has one block at Qm = 2 whose EROW is a
multiple of 16 and which makes one pass, so the allowance is 1 + 2 + 0 + 1
= 4 cycles on the large build. On the small build the drain stays ahead and
only the boundary group costs a cycle, so the allowance is 1. The 20 cycles
of a job that finds the rate recovery idle do not count, because every job
checked follows another without a gap. The limits are 4 for one
retransmission behind a new transmission, 4, 4, 4 for the trains at
E = 12672 (4, 344, 344 for the 8-bit train at 70%) and 4, 268, 268 for the
4-bit train at E = 8448, and 1 in every case on the small build. The trains
above the threshold (below) have no wait. At E = 13392 a row of 6696
symbols ends in a short group of s = 8, which adds one cycle, so their
limit is 5 on the large build. At E = 19032 the last group of s = 12 adds
none, so the limit is 4.

The keep-up figure holds for a memory that returns each burst whole, in the
order of its AR, at a fixed latency of at most 400 cycles, one beat a cycle,
and scaled for the same memory ready 7 cycles in 10 (interface chapter, HARQ
soft buffer). Every retransmission stall test therefore also runs against
that memory at 400 cycles, as ``_fixed`` at full rate and ``_fixed70`` with
the fixed pattern, held to the limits above.

The default testbench memory draws each read latency from 1 to 400 cycles
and interleaves the beats of all due bursts at random, so now and then a
burst returns later than the reorder buffer allows. A 4-bit block's 32
bursts hold 1,024 lines of values, so its ARs go out about 1,000 cycles
ahead of the combine and a late burst is absorbed. An 8-bit block's go out
about 495 cycles ahead, and the 8-bit train at E = 12672 has no margin left,
at full rate because it reads 792 memory lines in the 792 cycles of its
input, and at 70% because its combine runs at the memory's rate on R and W.
At the threshold, where the channel runs at its rate, a memory whose latency
varies from burst to burst stalls the input by its lateness, and no stall
bound is given there. ``top_retx_train`` and ``top_retx_train_mem70`` thus
keep every check but the stall limit, which is removed, and print their
stalls. The other tests at E = 12672 keep their limits, which they meet.
Under the random memory the 8-bit and 4-bit trains run instead at the
nearest E that the PRB and symbol counts give at least 5% above the
threshold for the memory's rate, held to the figure (``_margin`` and
``_margin_mem70``). The threshold is E = 12672 at full rate in both formats
and for the 4-bit train at 70%, and 16 x 1132 = 18112 for the 8-bit train at
70%. The trains run at E = 13392 (62 PRB, 10 symbols, 5.7% above) and at
E = 19032 (61 PRB, 14 symbols, 5.1% above).

The stalls of jobs 1 to 3 (job 1 alone for the two ``stall`` tests), in
cycles, from ``make test`` with ``TESTS`` set to these sixteen tests on each
build and seed. Every run passed. The limits are those of the table above
for the memory's rate, and none for the two threshold runs.

==================================  =====  =============  =============
test                                build  seed 7         seed 1
==================================  =====  =============  =============
``top_retx_train``                  large  0, 2, 42       0, 2, 31
``top_retx_train``                  small  0, 0, 1        0, 0, 1
``top_retx_train_mem70``            large  0, 245, 401    0, 207, 295
``top_retx_train_mem70``            small  0, 0, 1        0, 0, 1
``top_retx_stall_fixed``            large  0              0
``top_retx_stall_fixed``            small  0              0
``top_h4_retx_stall_fixed``         large  0              0
``top_h4_retx_stall_fixed``         small  0              0
``top_h4_retx_train_fixed``         large  0, 2, 1        0, 2, 1
``top_h4_retx_train_fixed``         small  0, 0, 1        0, 0, 1
``top_h4_retx_train_low_fixed``     large  0, 266, 265    0, 266, 265
``top_h4_retx_train_low_fixed``     small  0, 0, 1        0, 0, 1
``top_retx_train_fixed``            large  0, 2, 1        0, 2, 1
``top_retx_train_fixed``            small  0, 0, 1        0, 0, 1
``top_retx_stall_fixed70``          large  0              0
``top_retx_stall_fixed70``          small  0              0
``top_h4_retx_stall_fixed70``       large  0              0
``top_h4_retx_stall_fixed70``       small  0              0
``top_h4_retx_train_fixed70``       large  0, 2, 1        0, 2, 1
``top_h4_retx_train_fixed70``       small  0, 0, 1        0, 0, 1
``top_h4_retx_train_low_fixed70``   large  0, 266, 265    0, 266, 265
``top_h4_retx_train_low_fixed70``   small  0, 0, 1        0, 0, 1
``top_retx_train_fixed70``          large  0, 136, 230    0, 135, 231
``top_retx_train_fixed70``          small  0, 0, 1        0, 0, 1
``top_retx_train_margin``           large  0, 1, 2        0, 1, 2
``top_retx_train_margin``           small  0, 0, 1        0, 0, 1
``top_retx_train_margin_mem70``     large  0, 0, 1        0, 0, 1
``top_retx_train_margin_mem70``     small  0, 0, 1        0, 0, 1
``top_h4_retx_train_margin``        large  0, 1, 2        0, 1, 2
``top_h4_retx_train_margin``        small  0, 0, 1        0, 0, 1
``top_h4_retx_train_margin_mem70``  large  0, 1, 2        0, 1, 2
``top_h4_retx_train_margin_mem70``  small  0, 0, 1        0, 0, 1
==================================  =====  =============  =============


The stalls of jobs 1 to 3 (job 1 alone for the two ``stall`` tests), in
cycles, before and after the read issue was spaced by the beats of each
burst (HARQ chapter, Prefetch), from ``make test-top_<test>`` on each build
and the same runs on the RTL before the change:

=========================  =====  ====  ===============  ===============  ===============  ===============
test                       build  seed  100% before      100% after       70% before       70% after
=========================  =====  ====  ===============  ===============  ===============  ===============
``top_retx_stall``         large  7     0                0                0                0
``top_retx_stall``         large  1     not run          0                not run          0
``top_retx_stall``         small  7     0                0                0                0
``top_retx_stall``         small  1     not run          0                not run          0
``top_h4_retx_stall``      large  7     0                0                0                0
``top_h4_retx_stall``      large  1     not run          0                not run          0
``top_h4_retx_stall``      small  7     0                0                0                0
``top_h4_retx_stall``      small  1     not run          0                not run          0
``top_h4_retx_train``      large  7     0, 2, 1          0, 2, 1          0, 2, 1          0, 2, 1
``top_h4_retx_train``      large  1     0, 2, 1          0, 2, 1          0, 2, 1          0, 2, 1
``top_h4_retx_train``      small  7     0, 0, 1          0, 0, 1          0, 0, 1          0, 0, 1
``top_h4_retx_train``      small  1     0, 0, 1          0, 0, 1          0, 0, 1          0, 0, 1
``top_h4_retx_train_low``  large  7     0, 266, 265      0, 266, 265      0, 384, 265      0, 266, 265
``top_h4_retx_train_low``  large  1     0, 266, 265      0, 266, 265      0, 429, 265      0, 266, 265
``top_h4_retx_train_low``  small  7     0, 0, 1          0, 0, 1          0, 0, 1          0, 0, 1
``top_h4_retx_train_low``  small  1     0, 0, 1          0, 0, 1          0, 0, 1          0, 0, 1
``top_retx_train``         large  7     0, 34, 24        0, 2, 42         0, 230, 495      0, 245, 401
``top_retx_train``         large  1     0, 76, 1         0, 2, 31         0, 130, 439      0, 207, 295
``top_retx_train``         small  7     0, 0, 1          0, 0, 1          0, 0, 1          0, 0, 1
``top_retx_train``         small  1     0, 0, 1          0, 0, 1          0, 0, 1          0, 0, 1
=========================  =====  ====  ===============  ===============  ===============  ===============

Known misses
~~~~~~~~~~~~

A test may be marked for one check on one build only. ``KNOWN_MISSES`` in
``dv/tb/tests.mk`` lists ``TEST:CHECK`` pairs under the build whose miss is a
known issue, and the test then runs with ``+known_miss=CHECK``. The stall
limit is the only check that can be marked (``stall_limit``). With the mark a
job over its limit prints a line that starts with ``KNOWN MISS stall_limit``
instead of an error, and the run closes with ``KNOWN MISS`` when no other
check failed. Every other check still counts: the TB stream, the UCI and soft
streams, the records, the HARQ memory image and the cycle watchdog. ``make
test`` reports such a run as ``KNOWN`` with its miss line, counted neither as
a pass nor as a failure. A run that fails any other check is a failure, and
so is a ``KNOWN MISS`` line from a test that is not listed for the build.
``KNOWN_MISSES`` lists no test on either build.

We showed the mark with a deliberate test bug on a copy of the tree, with
``top_retx_train`` and ``top_retx_train_mem70`` listed for ``stall_limit``
on the large build and held to the stall limit, as they were before the
limit was removed at the threshold (Input stall limits). The
fault ``tb_data_bit`` of ``dv/tb/plant_fault.py`` inverts bit 0 of the 40th
beat of ``m_axis_tb``. ``llr_start_hold`` holds the start beat of job 2 for
16 cycles. All runs are at seed 7.

====================  =====  ====================================  ====================================================================================
fault                 build  mark                                  ``make test`` of the two trains
====================  =====  ====================================  ====================================================================================
none                  large  as listed                             both ``KNOWN``, with jobs 3 at 42 stall cycles against 4 and at 401 against 344
``tb_data_bit``       large  as listed                             both ``FAIL`` on TB beat 39, each log also showing its stall miss as known
``tb_data_bit``       small  both set with ``KNOWN_MISSES``        both ``FAIL`` on TB beat 39
``llr_start_hold``    small  none, as listed                       ``top_retx_train`` ``FAIL``, job 2 at 16 stall cycles against 1
``llr_start_hold``    small  ``TB_OPTS=+known_miss=stall_limit``   ``top_retx_train`` ``FAIL``, its ``KNOWN MISS`` line coming from a test not listed
====================  =====  ====================================  ====================================================================================

The output stall tests hold the input to the bound of the units' buffers that
the interface chapter derives (Output backpressure), and to the job slots.
``dv/tb/stall_bound.py`` fills the places of that section for every oldest
job and every count of its beats still to leave, from the vectors, and the
testbench reads the result with ``+stall_bounds``.

That section lists the places of a held TB stream, of a held soft stream and
of a held polar UCI stream. For a payload of 1 to 11 bits, which the UCI rate recovery folds
into one packet of one beat, we take the places from that chapter. Two packets
fit in the output slice and two more in the fold result entries. A fold job
starts only when its result will have room, so the job in the accumulators
counts against those two entries, and the next job keeps only the input slice
and the credits. Every job in the order queue holds an entry until its packet
is in the output slice, and that includes a job without a payload of the class
that waits behind one. On a stream that mixes polar and fold jobs, each job
fills the places of its own kind in stream order.

Every bound ends at the beat that takes the last credit of the held class. The
ingest commits a beat only with a credit of every class queue (UCI
demultiplexer chapter), so after that beat it takes none, whatever the beats
carry. A 2-bit HARQ-ACK sits in two runs of beats in each job, and the bound
of ``top_stall_ack2`` at seed 7 on the large build is 62 beats tighter than if it ran
up to the next beat of the class. The bounds of ``top_stall_tb`` and
``top_stall_csi2`` are the same either way.

The input took these LLR beats in all (``make test-<test>`` on each build),
with the oldest job ``k`` held back and the beats of its packet still to leave.

=====================  ====  =========================================  =========================================
test                   seed  large: k, left, taken, units, slots        small: k, left, taken, units, slots
=====================  ====  =========================================  =========================================
``top_stall_tb``       7     1, 8, 1,484, 1,486, 2,448                  0, 8, 1,720, 1,722, 4,384
``top_stall_csi2``     7     3, 8, 892, 892, 2,736                      1, 2, 1,413, 1,413, 4,658
``top_stall_ack2``     7     3, 1, 1,024, 1,024, 2,736                  2, 1, 1,667, 1,667, 4,932
``top_stall_csi1_rm``  7     3, 1, 1,088, 1,088, 2,736                  2, 1, 1,665, 1,665, 4,932
``top_stall_tb``       2     1, 8, 1,484, 1,486, 2,448                  0, 8, 1,720, 1,722, 4,384
``top_stall_csi2``     2     3, 8, 892, 892, 2,736                      1, 1, 1,413, 1,413, 4,658
``top_stall_ack2``     2     3, 1, 1,024, 1,024, 2,736                  2, 1, 1,667, 1,667, 4,932
``top_stall_csi1_rm``  2     3, 1, 1,088, 1,088, 2,736                  2, 1, 1,665, 1,665, 4,932
``top_soft_stall``     7     0, 78, 1,196, 1,198, 2,304                 0, 78, 1,446, 1,448, 4,384
``top_soft_stall``     1     0, 78, 1,196, 1,198, 2,304                 0, 78, 1,446, 1,448, 4,384
=====================  ====  =========================================  =========================================

In every test but ``top_stall_tb`` and ``top_soft_stall`` the input takes
every beat that the units allow, so each place is filled to its stated size.
``top_soft_stall`` runs at seeds 7 and 1, and in both the input stops 2 beats
short of the soft stream's bound on both builds, as ``top_stall_tb`` does
short of the TB stream's. The same test with 40 jobs of two blocks (``TB_SOFT_STALL`` set to
``--bg 2 --zc 208 --cbs 2 --jobs 40 --combine-seq 0 --no-es-crc --snr 10
--ack 4 --csi1 12``, seed 7), which is not in the suite, passed with 3,240
beats taken against 3,643 on the large build and 4,020 against 4,822 on the
small one. The head packet was then that of job 0's first block, and the
bound takes the last, so it is looser by about one block. While CSI part 1 is
held, every HARQ-ACK of ``top_stall_csi1_rm`` leaves within 12 cycles on both
builds and both seeds.

Governor checks
~~~~~~~~~~~~~~~

A governed block's cap depends on the cycle in which its engine starts it, so
the model cannot write every expected value ahead. The top-level tests of the
governor therefore check in two steps, and a test fails when either fails.

The testbench keeps its own TIME. It counts from 0 in the first cycle after
each reset, and it applies every TIME write that it sees on AXI4-Lite by the
interface chapter's rule (the written value from the second cycle after AW
and W have both been accepted). Every TIME read must return its count. With
``+gov_log=FILE`` it logs each reset, each TIME write, every TB beat with
the count in the cycle of its transfer, every record with the cycle of its
pop, every HARQ write response, every rise of ``irq``, every DEADLINE that
it sets at posting, the first accepted LLR beat of each job and the
counters at the end.

The model writes everything that does not depend on when blocks start, and
the testbench compares it as in the other tests. For a deadline far ahead or
already past, and for CBS alone, that is every value except the time stamp
``t`` of the per-block status words. For a deadline near the middle, a train
or half the TIME range behind, the vector files ``tb_mask.txt``,
``comp_mask.txt`` and ``stats_free.txt`` leave the decoded data, the status
words, the governed record fields and the six counters that depend on the
caps to the second step. ``dv/tb/gov_check.py`` then takes the log after the
last reset and, for every job:

- finds every cycle in which the testbench's TIME equalled each block's
  ``t``, between the job's first accepted LLR beat and the TB beat that
  carries the block's first bit, whose decision by ``t`` and DURATION comes
  before that beat. There must be at least one. The data of the first
  blocks leave while later blocks still decode, so the job's first TB beat
  bounds only block 0. A TIME write backwards can give two cycles of the
  window the same TIME. No more than ENGINES blocks may lie between their
  ``t`` and their decision at once, because an engine starts a load only
  after its previous decision (LDPC engine chapter, Channel buffer and
  load). A run that breaks this fails, and where ``t`` names two cycles
  the post-check keeps only the choices that keep it. Every cycle left
  must give the block the same stop. In
  ``top_gov_time_back`` at seed 7 one block (small build) and three blocks
  (large) had ``t`` in two cycles, and the engine count left one cycle for
  each,
- recomputes the cap from ``t``, DEADLINE, MIN_ITER, ITER_LIMIT, T_ITER and
  the blocks left per engine, and requires DURATION to equal
  ``T_DEC + (ITERS - 1) x T_ITER``,
- replays the block with the bit-exact decoder to the iteration that it
  reports, takes the decision rules in the specification's order at every
  decision (syndrome, CRC, the cap, then the backstop against the
  testbench's TIME at that decision), and requires the first rule that holds
  to be the reported one at the reported iteration,
- rebuilds the TB from the replayed blocks and compares every data beat,
  CRC_OK of every status word and the TB status word, DL_STOPS included,
- judges LATE from the testbench's TIME at the status beat and compares the
  whole record, CAPPED, MIN_CAP and LATE included, and then the counters.

The ring index of word 3 is left to the testbench, which checks it against
the slot in which it posted the job.

A run in which none of these checks fired fails. The post-check fails when
the vectors hold a governed job with a TB and no block of such a job was
checked (by its status word, or by its record where the model predicted the
job outright), when a job with CBS has a TB and no status word was
replayed, and when no record of a governed job was compared. It also reads
the closing count of every engine governor checker from the simulator log
(``--sim-log``), and fails when the counts are missing or add up to 0 while
blocks ran. Every ``top_gov_*`` and ``top_random_gov_*`` test and both runs
of ``top_governor`` pass the log. ``top_gov_uci_only`` has no block, so only
its governed records count there.

With ``--quiesced`` the post-check also takes the run that the quiesce
ended, from the reset before it. Its TB packets are matched to their jobs by
TAG, and the window of a time stamp starts at that reset. A record without
ABORT and its TB packet must equal the replay, as after any other run. A
record with ABORT must carry LATE exactly when the closing beat of its TB
packet left after DEADLINE. Its CAPPED and MIN_CAP must equal the replay's
when that packet closed with its status words, and be 0 when no TB packet
was sent or it was cut before its first data beat. A packet cut later
carries no status word, so for it only the ranges are checked (MIN_CAP 0 or
from MIN_ITER to ITER_LIMIT, CAPPED at most C, and CAPPED 0 when MIN_CAP is
0).

With ``--record-timing`` (a run of one job) the post-check bounds the cycle
in which the record entered the completion FIFO. It is not before the TB
status beat or the job's last HARQ write response, which the interface
chapter says the record waits for, and not after the first rise of ``irq``
(COMPLETION is enabled) or the record's pop. A record seen before its status
beat or last write response fails. ``top_gov_write_latency`` prints the
bounds against DEADLINE, and ``top_gov_record_late`` requires the record to
enter after DEADLINE while the status beat leaves by it, and the record to
be without LATE, as the chapter's Outcome rule says. At seed 7 the bounds
were 3 cycles apart in every run.

=========================  =====  ===================================  ===========================================
test                       build  record against DEADLINE (cycles)     last HARQ write response
=========================  =====  ===================================  ===========================================
``top_gov_write_latency``  large  560 to 563 before                    386 cycles before the status beat
``top_gov_write_latency``  small  448 to 451 before                    380 cycles before the status beat
``top_gov_record_late``    large  650 to 653 after, no LATE            1,213 cycles after the status beat
``top_gov_record_late``    small  770 to 773 after, no LATE            1,221 cycles after the status beat
=========================  =====  ===================================  ===========================================

With 400 cycles of write latency the last response of the new transmission
arrives before its decode ends, so the record follows its status beat by
at most 3 cycles and the case of a record after DEADLINE needs the longer
latency of ``top_gov_record_late``.

A deadline far ahead or already past is the same check with outcomes that
the model also predicted.

While TIME counts one a cycle, the backstop can stop a block only where the
cap's 32-bit numerator wraps. Take a block with cap ``c`` from a quotient
``q``. When ``q`` is at least MIN_ITER, its threshold lies at least
``T_LOAD + q T_ITER`` cycles after ``t``, and the last decision before the
cap comes ``T_DEC + (c - 2) T_ITER`` cycles after it. T_DEC - T_ITER is at
most 133 cycles in the iteration timing table, below T_LOAD, so that
decision comes first. When ``q`` is below MIN_ITER the cap is MIN_ITER,
and the cap's rule comes before the backstop at that decision. The
numerator wraps when DEADLINE lies between ``2^31 - T_TAIL - n T_LOAD`` and
``2^31`` cycles behind ``t``, and the cap is then ITER_LIMIT. With ``m =
DEADLINE - t - 2^31`` and ``n = 1``, the compare with the threshold wraps
as well: TIME is not before the threshold at a decision ``d`` cycles after
``t`` while ``d < m - T_TAIL``. With MIN_ITER of 1 the first decision
therefore stops on the backstop when ``T_TAIL + T_DEC < m < T_TAIL +
T_LOAD``, a window of 27 cycles at BG2 with 4 rows (T_DEC of 132). A
backstop fed with ``t`` instead of TIME would hold at every decision for
``T_TAIL < m < T_TAIL + T_LOAD``.

``top_gov_half`` reaches that window with no TIME write. With
``+ring_slots=2`` the testbench posts one job at a time and sets its
DEADLINE to its own TIME at posting plus ``2^31 + T_TAIL + 320 + 16 j`` for
job ``j``. The cycles from posting to the load were 452 (small) and 434
(large) at seed 7 (job 0, posted before the reset ends, waits longer), so
``m - T_TAIL`` ran from -101 to +334 on the large build and from -119 to
+316 on the small one, with at least 100 cycles to spare on either side of
the window. A design change that moved the load by more than that leaves
the test without a deadline stop, and the test then fails. The post-check
replays every block and counts those that a backstop fed with ``t`` would
stop otherwise (``--expect-stamp-sensitive``). Both builds stopped two
blocks on the backstop, at ``m - T_TAIL`` of 142 and 158 (large) and 140
and 156 (small), ran the blocks just below the window to ITER_LIMIT, and
had eight blocks that a backstop fed with ``t`` would have stopped at their
first decision.

``make test-model`` runs the post-check on logs written from the model as a
design that follows the specification would produce them, which must pass,
and on copies with one deliberate test bug each, which must fail. These bugs
are planted in logs that the test writes, or in the post-check as the test
loads it, never in the product.

=========================================  ===================================================
deliberate test bug                        the post-check reports
=========================================  ===================================================
cap of the first block one above           CAP against the formula
DURATION of the first block one above      DURATION against T_DEC and T_ITER
``t`` from before the first LLR beat       ``t`` outside the block's window
backstop one iteration early               the stop iteration against the replay
a TIME write backwards left out of the     ``t`` outside the window of a later block, and no
log                                        time stamp in two cycles
the replay gives up on every block, with   no governed block, status word or governed record
the counters left out (``--no-stats``)     checked (the post-check before these counts passed it)
the engine checkers' count at 0, or its    the checkers saw no block, or the log has no count
line missing from the simulator log
block 1 loaded 10 cycles after block 0,    more than ENGINES blocks between their ``t`` and
on the small build's one engine            their decision at once
=========================================  ===================================================

Overload figure
~~~~~~~~~~~~~~~

``make test-top_governor`` runs one train twice on the build: 6 jobs of two
BG1 blocks at Zc = 384, rate 1/2 at an Es/N0 of -1.5 dB, so that blocks run
to ITER_LIMIT (25). The model spaces the deadlines evenly so that decoding
every block at ITER_LIMIT needs 1.5 times the time before them, and prints
the share at MIN_ITER (2), which must stay below 0.7 (0.19 on the large
build), and the share that the LLR beats take. With GOV every status beat
must leave by its deadline. The same train without GOV, with CBS so that
its blocks still report, must miss at least one. Both post-checks print the
late count and the smallest slack.

At seed 7 the runs gave these figures (``make test-top_governor``). The
slack is DEADLINE less the testbench's TIME at the status beat, and the
smallest is the worst.

=====  =====================================  ========================================
build  with GOV                               without GOV
=====  =====================================  ========================================
large  0 of 6 late, smallest slack 130        6 of 6 late, smallest slack -11,436
small  0 of 6 late, smallest slack 82         6 of 6 late, smallest slack -19,394
=====  =====================================  ========================================

The deadlines are spaced by the load, so the train needs no more than six
jobs to show the figure. A train of 12 jobs gave the same result on both
builds: none late with GOV (smallest slack 35 cycles on the large build and
67 on the small one), and every job late without it (-22,087 and -40,769).
The six-job train simulates 65,170 cycles on the large build and 124,822 on
the small one, against 122,398 and 239,452 for twelve jobs.

The first run on the large build, with a T_TAIL of 200 cycles, had 6 of the
12 status beats late, the worst by 79 cycles. Both blocks of a job decide
within about 20 cycles of each other on the two engines, and the TB packet
then still holds 263 data beats, two status words and the status beat, so
the status beat left 300 cycles after the last decision. The large build's
T_TAIL is now 320 cycles, and the figures above come from that tree.

Every other governor test (``top_gov_*`` and ``top_random_gov_s*``) passed
on both builds at seed 7, with the governor in the RTL, each with its
post-check. The deadline stops of ``top_gov_time_jump`` (one on the small
build, two on the large) and the middle caps of ``top_gov_mid`` (six on each
build, smallest slack 27 and 29 cycles) come from those runs. After the
counts of checked blocks, the quiesced-run checks and the record timing were
added, all 24 governor targets (the 21 ``top_gov_*`` tests, both
``top_random_gov_s*`` and ``top_governor``) were run again one at a time on
each build at seed 7 and passed, with the overload figures of the 12-job
train unchanged. The longest was ``top_governor`` with that train (528 s on
the small build, on a loaded machine), and the four new tests took 16 to 117
s each. The check on the engine count for blocks whose ``t`` names one cycle
was added after those runs and was run again on their logs, where it passed.

Checks under a quiesce
~~~~~~~~~~~~~~~~~~~~~~

While a quiesce runs, a packet may close early, and a packet that had not
started may never come. Each output checker therefore matches the first
beat of a packet to the first expected packet from its position with the
same TAG (and segment on a UCI stream), and compares every beat with that
packet as a prefix. The closing beat of a cut packet is the only one not
compared, and it must carry the packet's TAG and ABORT (on the TB stream, in
a status beat whose ABORT bit is set). A packet that ends normally must equal
the model's in full.

A record with ABORT must still belong to its own job. TAG and PART1 are the
ones the model gives the job, and no error flag other than ABORT may appear
that the model does not give it. TB_PRESENT is set exactly when a TB packet of
the job has closed, and then CRC_OK, C, FAILED_CBS, MAX_ITERS, EARLY_STOPS and
ITER_SUM must equal the status word on its closing beat. Without a TB packet
they must be 0, which the interface chapter implies but does not state.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

The faults below are deliberate test bugs, planted only to show that a check
can fail. ``dv/tb/plant_fault.py FAULT DIR`` copies the tree to ``DIR`` and
places the fault in a wrapper between the copied ``pud_top`` and its ports,
so the RTL of the product is never changed. Each row names the run in the
copy and what it reported, on the large build at seed 7 unless the row says
otherwise. The first two and ``irq_delay`` were run before the RTL wrote the
ring index, with ``TB_OPTS=+no_ring_index``, and the three LLR faults and the
last two on the tree with it, the LLR faults with the bound of the units'
buffers. The testbench before the checks of this section passed the first
two faults with no error of theirs. In the last two the simulation itself passed, and
only the governor's post-check failed. ``uci_output_fifo`` was run once the bound
covered every UCI class.

======================  ==================================================================  =========================================================================================
fault                   planted behaviour                                                   run and result
======================  ==================================================================  =========================================================================================
``cut_packet_tag``      TAG one higher on the closing beat of a TB packet cut by a quiesce  ``make test-top_quiesce`` fails: the cut packet matches no expected packet, and the ABORT record sees no TB packet
``abort_record_tag``    TAG one higher in COMP_DATA0 of a record with ABORT                 ``make test-top_quiesce`` fails on the three aborted records
``llr_overflow_drop``   LLR beats taken and dropped once ``m_axis_tb`` has waited 1,000     ``make test-top_stall_tb`` fails: beat 1,486 taken at the bound of the units' buffers, far
                        cycles                                                              inside the job slots' bound of 2,448, and the UCI values differ
``irq_delay``           ``irq`` one cycle late                                              ``make trace-smoke BUILD=large`` fails: the traces differ at the first ``irq`` line
``llr_input_fifo``      a 32-beat FIFO in front of the LLR input, so the port takes beats   ``make test-top_stall_csi2`` fails: beat 892 taken with job 3's packet held whole, where
                        while the block holds them back                                     the units' buffers allow 892 beats. The job slots' bound of 2,736 is not reached, and no
                                                                                            other check reports an error. ``make test-top_stall_tb`` fails the same way at beat
                                                                                            1,486, and ``make test-top_stall_csi2 BUILD=small`` at beat 1,412
``llr_start_hold``      the job-start beat of job 2 held 16 cycles more                     ``make test-top_h4_retx_train`` fails: job 2 stalls 16 cycles against its limit of 4.
                                                                                            Job 3, the only job that the earlier check looked at, stalled 0
``uci_output_fifo``     a 2-beat FIFO behind ``m_axis_ack`` and ``m_axis_csi1``, so         ``make test-top_stall_ack2`` fails: beat 1,024 taken, where the units' buffers allow 1,024
                        two more fold packets leave the block while the stream is held      beats. ``make test-top_stall_csi1_rm`` fails the same way at beat 1,088. The job slots'
                                                                                            bound of 2,736 is not reached, and the only other error comes from the same check,
                                                                                            which stops watching at that beat. Every value matches the model. On the small
                                                                                            build both fail the same way, at beats 1,667 and 1,665
``irq_at_status_beat``  ``irq`` raised by a TB status beat, ahead of the record it          ``make test-top_gov_record_late`` fails: the record was visible at cycle 1,341, before its
                        announces                                                           last HARQ write response at cycle 2,553
``abort_record_late``   LATE inverted in COMP_DATA3 of a record with ABORT                  ``make test-top_gov_quiesce_mid`` fails: LATE 1 on both aborted records, whose TB packets
                                                                                            closed before DEADLINE
``tb_data_bit``         bit 0 of the 40th beat of ``m_axis_tb`` inverted                    the two 8-bit trains fail on TB beat 39 on both builds, with their stall miss still
                                                                                            reported as known on the large build (Known misses)
``llr_input_fifo``      the 32-beat FIFO above, on the soft stall                           ``make test-top_soft_stall`` fails: beat 1,198 taken, where the soft stream's places allow
                                                                                            1,198 beats. The job slots' bound of 2,304 is not reached, and the only other error
                                                                                            comes from the same check, which stops watching at that beat
``llr_start_hold``      the same fault as above, on the new stall tests                     ``make test`` of ``top_retx_train_fixed``, ``top_h4_retx_train_margin`` and
                                                                                            ``top_retx_train_margin_mem70`` fails each on job 2 at 16 stall cycles against 4, 5
                                                                                            and 4. ``top_retx_train_fixed70`` passes, with job 2 at 136 cycles against 344, because
                                                                                            the start beat is held while the job waits for a code-block buffer anyway
======================  ==================================================================  =========================================================================================

Release 1.0 port traces
~~~~~~~~~~~~~~~~~~~~~~~

A job that leaves HARQ4, GOV and CBS clear must behave exactly as in release
1.0 at every port. ``make trace-release`` checks this on both builds for
``top_smoke``, ``top_customer``, ``top_rv_sequence``, ``top_ack_latency``,
``top_random_s1`` and ``top_quiesce``. It takes the RTL of the release commit
(``TRACE_RELEASE``) out of the repository history into the build folder,
with the checkers and memory models that bind to it, and runs each test on
the same vectors twice under this tree's testbench, once with each RTL. With
``+trace=FILE`` the testbench writes one line per transfer at every port of
``pud_top`` with its cycle, and every change of ``irq``. The two traces must
be equal line for line, except the data of COMP_DATA3 reads, which now
carries the ring index (``dv/trace/compare.py``). The release run gets
``+no_ring_index``, so its word 3 is not checked. The target fails when
either run fails, when a trace has no closing line, or at the first line
that differs.

It stays outside CI because it needs the repository history, which a clone
of the delivered tree may not have, and because it doubles the run time of
the tests it covers.

With ``TRACE_EXACT=1`` the older commit runs as it is, its own ``pud_top``
with no wrapper, pacing patch or ``+no_ring_index``, and every field is
compared, word 3 included. Nine more tests are traced then
(``ack2_hop``, ``ack2_hop_edge``, ``random_s2``, ``random_urgent_s1``,
``preempt_harq4``, ``preempt_quiesce_h4``, ``gov_quiesce``,
``random_gov_s1`` and ``reset_alone``), so that the fold classes of every
size, polar CSI, parking with URGENT and HARQ4, governed jobs, quiesce and
reset in mid-traffic are reached. ``make trace-release TRACE_RELEASE=<commit>
TRACE_EXACT=1`` is how a re-timing is shown to move no port event.

``make trace-release`` was run at seed 7 on the final tree, with the ring
index, 4-bit HARQ storage, the governor and the re-timed engine, front end
and HARQ manager in the RTL, and every one of the twelve pairs of traces was
equal, from 462 transfers (``top_smoke``, large) to 24,915
(``top_random_s1``, small). Its ``random_s1`` run draws no HARQ4
(``--harq4-share 0``), because the release RTL cannot serve 4-bit regions.
It was run before that too, with ``TB_OPTS=+no_ring_index`` on the tree
before these features were in the RTL and again on the tree with them, with
the same result.

Proofs
------

.. list-table::
   :header-rows: 1
   :widths: 14 60 26

   * - job
     - property
     - depth
   * - ``shift``
     - the shift network equals rotation modulo Zc, at 8 and 16 lanes
     - k-induction, unbounded
   * - ``uci_demux``
     - the demultiplexer conserves LLRs, at 4 lanes
     - bounded, 20 and 18 steps
   * - ``harq``
     - the HARQ manager loses, duplicates and reorders no combine, and no read of a block goes out before the last write response of every older block on its region, with quiesce held low, two read IDs, two-line bursts and two blocks in the table
     - bounded, 20 steps
   * - ``harq_quiesce``
     - the same with quiesce free (raised at any step and then held until reset): every line leaves once, in order, with the last flag of its block, combined with the old line of its own address or, where the quiesce stopped its read, with 0, and no AR or AW is raised under quiesce
     - bounded, 20 steps
   * - ``harq_collision``
     - the smallest collision, a combining block behind a new block on its region, must be reached: the run asserts that it never happens and must fail
     - fails at step 13 of 20
   * - ``harq_equiv_M37``
     - the HARQ combine with mutant M37 applied equals the combine from reset, at two values a line, with every output compared when it is taken
     - unbounded (PDR), about 1 min
   * - ``cb_sched``
     - blocks retire in the order sent within their iteration budget plus 7 cycles, with two abstract engines; with ungoverned commands, again with any command governed and free start estimates, and again with URGENT, HARQ4, urgent pulses, resumed commands, park ring sizes and decision stalls free
     - unbounded (PDR) for ungoverned commands and for preemption, bounded at 24 steps for governed ones
   * - ``sched_equiv_M64``, ``sched_equiv_M65``
     - the scheduler with mutant M64 or M65 applied equals the scheduler, with one and with two engines: by induction over the signals that match by name, which holds from any state both share, and for M64 with one engine by a miter from reset, with every ready, valid and report compared in every cycle and every data output while its valid is set
     - unbounded: induction, 20 s a run; M64 with one engine by PDR from reset, which was still open after 30 min and is not a formal job (known issues)
   * - ``engine_stop``
     - the engine's stop unit at 2 lanes, for ITER_LIMIT of 1 to 63 and any cap from 1 to ITER_LIMIT, with the read and write streams, MIN_ITER, the backstop time and TIME in every cycle free under the orders below: a block stops only Kb + 8 cycles after the last write of an iteration, always at the decision of iteration cap - 1, at every clean syndrome with ES_SYN, every passing CRC with ES_CRC and every governed decision after MIN_ITER iterations whose TIME is not before the backstop time, with the code of the first rule that holds and the iteration count of that decision, and the CRC has taken all Kb columns of the snapshot by then
     - k-induction, unbounded (depth 4), 46 s of solver time with its failing and cover runs
   * - ``engine_bound``
     - the whole engine at 32 lanes, one block of one line at Zc = 2, with its syndrome, sign flips, CRC result and data memories free, and GOV, MIN_ITER (1 to ITER_LIMIT), DEADLINE, T_ITER and TIME in every cycle free: ``stat_valid`` comes within ITER_LIMIT x (E_rows + 12) + Kb + 54 cycles of the load end and at least ITERS x E_rows + Kb + 9 cycles after it, with ITERS from 1 to the block's cap, and the cap lies between MIN_ITER and ITER_LIMIT (ITER_LIMIT without GOV), for BG1 at 4 rows with one iteration and BG2 at 4 to 6 rows with up to two
     - bounded, 236 steps, every block decided by step 234 (asserted), 5.7 min of process time, and 1.8 min for its failing run, which still fails at step 155 (23 min of wall time on a machine loaded about ten times over)
   * - ``engine_gov``
     - the governor alone on each build, after any load from any state, with C, r, ITER_LIMIT, MIN_ITER (1 to ITER_LIMIT), T_ITER (1 to 511), DEADLINE and TIME free: the stamp is TIME of the load's first cycle, the cap is ITER_LIMIT until step 10 and from step 11 the interface chapter's cap, CAPPED agrees with it, and from step 5 the backstop time is the interface chapter's formula, each until the next load or reset, through 30 lemmas that tie every register of the steps and the divider's after each of its six steps to the formula
     - k-induction, unbounded (depth 2), each lemma a run of its own on each build
   * - ``engine_equiv_M45``
     - the governor with mutant M45 applied equals the governor from reset on both builds, with loads, resets and TIME free and the command held as the engine holds it: every other register and output in every cycle, and the backstop time in every cycle from step 6 of a load until the next load
     - unbounded (PDR after signal correspondence, then k-induction at depth 4), 20 s for both builds

Each property is also a concurrent assertion in the unit's bound checker and
runs in every simulation. The governor's lemmas are in ``pud_engine_gov_chk``
(below).

The HARQ harness returns, for every read, a tag of the line's address, so an
output line shows which old line it was combined with. Read order is checked
where it is decided, at the AR, because a value check at the output would
need several more steps. The 20 steps reach the smallest collision with room
to spare. Counted from the harness's constraints, the new block's record is
taken at step 1 (the first cycle after reset) and its line at step 2. The
line passes the input skid and the two combine stages and reaches the write
issue at step 5, the AW is raised at step 7, the W beat follows at step 9
after the line queue's read-ahead, and the memory model gives the B response
at step 10, one cycle after the last W beat. The table releases the block at
step 11, and the younger block's AR goes out at step 12. The assertion on that
AR is evaluated at step 13, which is where ``harq_collision`` fails. If a
change to the unit moved the collision beyond the depth, that run would pass
and the check would fail. On a copy of the unit whose table never holds a
read back (``rd_blocked`` tied low), ``harq`` fails at step 5.

The quiesce run holds quiesce high once it has been raised, because leaving
quiesce without a reset gives undefined results (interface specification,
Quiesce and reset). With quiesce free to toggle, the solver finds a read ID
reused while it is still open, after the prefetch and the combine have lost
step, which that section allows.

Engine stop bound
~~~~~~~~~~~~~~~~~

The scheduler proof above runs with abstract engines, so the real engine has a
checker of its own, ``pud_engine_stop_chk``. It is bound into every
``pud_ldpc_engine``, so it runs in the engine tests and in every top-level
test. It watches the engine's ports and one signal of its top module, so it
does not depend on how the engine is split into modules. Blocks are numbered in command order. A block starts at
the last of four events:

* its last ``ld`` line, plus the fill lag of the channel buffer,
* the decision (``stat_valid``) of the block before it,
* the last ``dec`` beat of the block two before it, because the block before
  it keeps the engine until the output buffer is free,
* when the block before it has SOFT, the last soft line of the soft packet
  before that block's own, because the block before it keeps the engine until
  the soft buffer is free.

Its decision must then come within

``ITER_LIMIT x (E_rows + 12) + N_col + Kb + 58``

cycles of that start, where ``E_rows`` is the number of nonzero blocks in
rows 0 to ROWS - 1 of the graph (316 for all 46 rows of BG1, 36 for the first
4 rows of BG2). The terms come from the engine chapter:

=======================  ======================  ==========================================================
term                     cycles                  reason
=======================  ======================  ==========================================================
iteration                ``E_rows + 12``         one read slot per nonzero block and at most 12 idle slots
load                     ``N_col + 7``           from the load start to the first read slot
start of the load        3                       from the start event through the idle state
write tail               40                      the last iteration's writes after its last read
decision                 ``Kb + 8``              after the last write
fill lag                 ``N_col + 8``           added to the last ``ld`` line (below)
=======================  ======================  ==========================================================

The fill lag is needed because the channel buffer holds up to three lines
that it has accepted but not yet placed, and it places them at one column end,
line end or gap edge per cycle. The checker also asserts that a decision never
comes sooner than ``N_col + E_rows`` cycles after the later of the block's last
line and the two other events, and that ITERS lies between 1 and ITER_LIMIT.
At the end of a run it prints the least slack seen against the bound. It was
25 cycles in ``engine`` and ``engine_random``, 27 in ``engine_r2``, 30 in
``engine_large`` and 929 in ``top_smoke``. With the 58 cut to 30, ``engine``
fails on block 5 (BG1, every row, three iterations).

The checker also takes the engine's load end (``load_done`` of its top
module) and asserts from it the bound that ``engine_bound`` proves below,
``ITER_LIMIT x (E_rows + 12) + Kb + 54`` cycles to ``stat_valid`` and at least
``ITERS x E_rows + Kb + 9``. With the 54 cut to 25, ``engine`` fails on
block 5.

Two SymbiYosys runs prove the stop logic itself. ``engine_stop`` takes
``pud_ldpc_stop`` alone at 2 lanes and drives its inputs from a harness that
keeps the orders of the read and write streams and nothing more:

* iteration j's syndrome window opens after iteration j - 1's and only once
  iteration j - 2 has ended, and never with ITER_LIMIT iterations opened,
* iterations end in order, each after its window opened, and the close of a
  window comes one cycle before its iteration's end,
* two iteration ends are at least Kb + 8 cycles apart (an iteration has at
  least 36 edges),
* a layer of iteration j - 2 never finishes in the cycle where window j opens,
* the command fields, the cap, MIN_ITER, GOV and the backstop time hold from
  the load end to the stop, the cap lies between 1 and ITER_LIMIT, and the next
  load ends at least 8 cycles after a stop.

Layer parities, sign flips, the CRC result, TIME in every cycle and all data
are free. The windows still open only up to ITER_LIMIT, because the read
stream does not know the cap, so an iteration past the cap may start and must
be dropped by the cap's stop. The stop unit joins a write's sign flips a cycle
after the harness takes them, so the invariants tie the unit's flip register,
together with the flip still in flight, to the harness's window state, and
its clean flag to the harness's one cycle after the iteration end. The
harness keeps its own syndrome windows and decision points, and the proof
closes by k-induction with invariants that tie the unit's counters and
windows to them. ``pud_ldpc_stop_chk``, bound into every stop unit, asserts
the same decision rules and every order above in each engine and top-level
simulation. With the decision point moved one cycle early, the same harness
fails at step 35, and a cover run of it reaches a stop at the limit after
three iterations, a syndrome stop after two, a CRC stop after one and a
decision that lets the block go on.

A second checker, ``pud_engine_gov_chk``, is bound into every engine next to
``pud_engine_stop_chk``. It takes TIME itself in the first cycle of each
block's load (the engine's state going from idle to load) and asserts, when
the block's header leaves, that its T is that TIME, that its cap lies between
MIN_ITER and ITER_LIMIT (and is ITER_LIMIT without GOV), that ITERS is at
most the cap, and that CAPPED and GOV agree with the command. It also holds
the concurrent twin of every lemma of ``engine_gov`` (Governor arithmetic),
with its own count of the steps from the load and its own partial product
of the divider, so each step of every governed and ungoverned block in every
simulation is checked against the formulas. It prints the
number of blocks it checked, and every engine test fails when that line is
missing or shows no block. The top-level tests bind it too, and the
governor's post-check requires the counts of every engine in the run to
add up to more than 0 (Governor checks).

``engine_bound`` elaborates the whole engine at 32 lanes. The syndrome, the
sign flips, the CRC result, the entry table's shifts and columns, and every
memory of the data path are cut points, so the proof keeps the command queue,
the channel buffer's control, the load, the active layer list, both
sequencers, the row queues' levels and the write pipeline's control. One
command and its line are sent at reset, and the graph, row count, iteration
limit and early-stop enables are chosen freely. The 54 cycles are the engine
chapter's budget counted from the load end: 5 cycles to the first read slot,
at most 40 cycles of write tail after the last read slot, Kb + 8 cycles to the
decision and one to ``stat_valid``. With the early stops off, BG1 at 4 rows
and one iteration is the last to raise ``stat_valid``, at step 232 of the
run, 140 cycles after its load end against a bound of 164, which is also the
least slack (24 cycles) of the blocks covered. An assertion that the block
has decided by step 234 keeps a change that slows the engine from passing
unnoticed. With no idle allowance and a tail of 32 the run fails at step 155
(BG2, 4 rows, one iteration, 79 cycles against 78). The ``wide`` task of the same file adds
BG1 at 5 and 6 rows and BG2 with three iterations at 262 steps, where BG2
at 6 rows and three iterations is the last, at step 257 (181 cycles, bound
238). It passed in 6 minutes of solver time and is not part of
``make formal``. Blocks with more rows or iterations need a depth that does
not finish in CI, and they are checked by ``pud_engine_stop_chk`` in
simulation only.

Governor arithmetic
~~~~~~~~~~~~~~~~~~~

``engine_gov`` drives ``pud_ldpc_gov`` alone (``formal/engine/gov_formal.sv``)
and checks it against the interface chapter's cap and backstop formulas,
written afresh in the harness with T_LOAD and T_TAIL typed in from that
chapter's table. Loads and resets come freely, and the governor may start in
any state, because nothing is claimed before the first load. The block's
command and its time stamp ``t`` are free constants of the run, and TIME must
show ``t`` in the first cycle of every load. That loses nothing, because each
claim is about the last load and every state that earlier blocks can leave is
among the free start states. A constant also lets the solver share every term
of the formula between the cycles of an induction step, which is what made
the earlier bounded form of this proof stall at the divider's last step.
C, r (below C), ITER_LIMIT, MIN_ITER, T_ITER (any nonzero value, not only the
table's), DEADLINE and TIME are free, so numerators of either sign, time
stamps on both sides of the wrap and backstop times that wrap below 0 are all
in reach. The cover run reaches each of these.

The proof is a chain of 30 lemmas, each one expression that holds in every
cycle from a given step after the load until the next load or reset. Lemma N
is proved by k-induction (depth 2, unbounded) with lemmas 1 to N - 1 taken as
given, each in a run of its own on each build (``lemmaN`` and
``lemmaN_small`` of ``formal/engine/gov.sby``). Each lemma is also a
concurrent assertion in ``pud_engine_gov_chk``.

==========  ===========  ==================================================================
lemmas      from step    claim
==========  ===========  ==================================================================
1           0            the step count, the first-cycle flag and the divider's run flag follow the load
2 to 4      1            the stamp is ``t``, the block count is n, and MIN_ITER x T_ITER
5 to 8      2            n x T_ITER, n x T_LOAD, n - 1 and T_LOAD + MIN_ITER x T_ITER
9, 10       3            the numerator, and the backstop product's byte halves
11, 12      4 and 5      the backstop product (with the split run's result), then the backstop time
13          4            the numerator's sign and the flag of 64 divisors or more
14 to 27    4 + j        after j restoring steps (j = 0 to 6), with N in range, ``R + (P << (6 - j)) = N``, ``R <= N``, ``R < d << (6 - j)``, the divisor register is ``d << (5 - j)`` and the quotient is below ``2^j`` (even lemmas), and for any N, ``P`` is the low j bits of the quotient times d by Horner's rule (odd lemmas)
28          10           with N in range, ``q d <= N < q d + d``, so q is ``floor(N / d)``
29, 30      1 and 11     the cap is ITER_LIMIT until step 10 and from step 11 the formula's cap, with CAPPED agreeing
==========  ===========  ==================================================================

Here N is the formula's numerator, d is n x T_ITER, R the divider's remainder
and q its quotient. ``P`` is a sum that the harness keeps as the divider
decides each bit (twice the last sum, plus d when the bit is 1), so that the
divider's own invariant holds no product, and the odd lemmas tie it to the
quotient. The harness never divides: ``floor(N / d)`` is the one q with
``q d <= N < q d + d``, and a negative numerator gives MIN_ITER and one of 64
divisors or more ITER_LIMIT. The split of the backstop product into byte
halves is proved on its own for every pair of operands (the ``split`` run)
and taken as given by lemma 11.

Lemmas 5, 10 and 27 run under Bitwuzla and the rest under Yices. Yices took
113 s and 64 s for lemmas 5 and 10 and did not decide lemma 27 in 240 s,
where Bitwuzla takes under a minute for each. Every run has a limit of 360 s,
and a run that reaches it fails the job. ``make formal-engine_gov`` passed in
221 s of wall time with the two builds' runs side by side, the longest run
being lemma 27 (43 s of process time on the large build and 58 s on the small
one). The cap is settled at step 11 and the backstop time at step 5, far ahead
of the first decision at T_DEC (132 cycles at least). The ``early_backstop``
and ``early_cap`` runs check the backstop time one cycle before step 5 and the
cap one cycle before step 11, and must fail, and they fail at steps 5 and 11.

Each lemma was run on a copy of the governor with one line changed, and each
failed its run with the lemma named below. Lemma 28 composes lemmas that a
fault of the governor breaks first, so it was shown to fail on a copy of the
harness whose upper bound is 1 below ``q d + d``. The same numerator fault on
a copy of the tree fails ``make test-engine_gov``, where ``pud_engine_gov_chk``
reports the numerator from step 3 of the first block on.

==================================================================  =====================
line changed in the copy                                            failing lemma
==================================================================  =====================
the step-3 divider window runs to step 9                            1 (``a_steps``)
the stamp is TIME + 1                                               2 (``a_stamp``)
the two-engine block count drops its rounding                       3 (``a_blocks``)
n x T_ITER taken from n - 1                                         5 (``a_block_iter``)
the numerator takes T_TAIL - n x T_LOAD for T_TAIL + n x T_LOAD     9 (``a_numerator``)
the high byte half taken from bits 13 to 7                          10 (``a_halves``)
the backstop product added to the backstop time                     12 (``a_backstop``)
the range flag compared with 32 divisors                            13 (``a_flags``)
the remainder kept when the trial is positive                       16 (``a_divider_step1``)
the divisor not halved                                              16 (``a_divider_step1``)
the quotient bit inverted                                           17 (``a_partial_step1``)
the harness's upper bound 1 below ``q d + d``                       28 (``a_quotient``)
the floor compared the wrong way                                    29 (``a_cap``)
the cap written at step 9                                           29 (``a_cap``)
CAPPED set when the cap equals ITER_LIMIT                           30 (``a_capped``)
==================================================================  =====================

The mutant miter (``formal/engine/gov_equiv.py`` and ``gov_equiv.sv``) takes
a row of ``dv/mutants/mutants.tsv`` on the governor, applies it to a copy
under another module name, and runs the copy beside the governor on the same
free inputs. One run proves every register but the backstop time equal in
every cycle, by signal correspondence and PDR, and a second run takes that as
given and proves the backstop time equal from step 6 of every load until the
next one, by k-induction. A third run compares the backstop port in every
cycle and must fail for M45, and it fails two cycles after reset, where the
governor still shows 0 and the mutant DEADLINE - T_TAIL. On a copy whose
mutant also adds 1 to the backstop time after step 9, the second run no
longer proves.

Mutants
-------

The soft output added rows M63 to M68, drawn over the scheduler's changed
lines (``draw.py --unit sched --since`` the tree before it, first two
control and two data lines, then one of each). ``cb_sched_e2`` kills M63,
M66, M67 and M68 (``python3 dv/mutants/run.py --only M63 M66 M67 M68``). M68,
which resets the soft output's open-packet flag to 1, shows only as the
scheduler not being idle after a reset, which the bench now checks in the
first cycle after each reset. M64 and M65 cannot be caught by a test. M65
changes a wire that only gathers FIFO levels for lint. M64 sets the last
flag of a padding engine that does not exist, which with two engines is not
even built and with one engine is never selected, because every entry of
the soft order queue is engine 0. Both are proved equal to the scheduler by
``formal/cb_sched/sched_equiv.py`` (``make formal-sched_equiv_M64`` and
``_M65``), both among the formal jobs. The soft order queue's entries are
not reset, so with one engine an entry that was never written could hold
engine 1. The scheduler therefore ties the queue's head to engine 0 when it
has one engine, and the induction run then proves M64 with one engine as
well (it cannot without the tie). The proof purges wires that nothing reads
before it matches the two designs, because M64's own padding wire differs
and drives nothing. A killable mutant (M63 with one engine, M66 on both
builds) fails the induction run, as it must. The rows on lines that the soft
output moved (M07, M10 to M13, M32, M34, M36, M43 and M49 to M51) now give
their new line numbers, and M35 follows its line, which now ends the
statistics range at STAT_SOFT.

The scheduler's part of preemption added rows M69 to M72, drawn over its
changed lines (``draw.py --unit sched --test cb_sched_preempt_e2 --control 2
--data 2 --since`` the tree before it). ``cb_sched_preempt_e2`` kills all
four (``python3 dv/mutants/run.py --only M69 M70 M71 M72``). The scheduler
rows on lines that ``pud_cb_decide`` moved (M10, M11, M49 to M51, M64 and
M65) give their new line numbers. M10, M11 and M49 to M51 are killed again
on them, and M65 is proved equal again with one and with two engines
(``make formal-sched_equiv_M65``). The rows of ``pud_regs`` and
``pud_crc_deseg`` that the preemption ports moved (M12, M13, M34 to M36 and
M52 to M54) give their new line numbers on the merged tree, where ``make
test-mutant_draw`` passes.

Preemption then added rows M73 to M80 over the changed lines of the five
units (``draw.py --since`` the tree before preemption, random source
``obihiro-preempt``): one control and one data line each of the HARQ
manager, the scheduler and the front end, and one control line each of CRC
and desegmentation and of the register file. M74 runs ``harq4_park``
instead of ``harq_park``, because its line forms the park ring address,
which only HARQ4 blocks use. Each test passed on the unchanged tree first,
and seven rows are killed (``python3 dv/mutants/run.py --only M73 M74 M75
M76 M77 M78 M79 M80``):

=====  ==========================================================  ============================================================
row    fault                                                       how it fails
=====  ==========================================================  ============================================================
M73    write line queue pushed without a burst command             ``pud_harq_wr_chk`` sees unknown lines held in the queue
M74    park ring address with its upper bits set                   resumed HARQ4 lines come back as zeros
M75    reset of the decision unit inverted                         ``urgent_pending`` unknown, then not following the count
M76    pbit queue room inverted                                    pbits and lord bits differ from the park rules
M78    front end resume record never marked fresh                  ``pud_frontend_chk``: resume idle differs from its state
M79    TB packet abort raised outside a quiesce                    the bench sees an abort outside a quiesce
M80    reset of the completion record unit inverted                URGENT records out of order and slots freed wrongly
=====  ==========================================================  ============================================================

M77 survives ``frontend_urgent``. It makes the region check write the entry
of the calculator's slot whenever the job has UL-SCH, not only at its push.
Before the push that slot is not in flight, and every read of an entry is
gated by its in-flight bit. After the push the entry is written again with
the values of the push until the next job starts, because the scan has
ended and the descriptor words and the block count change only after that
start. So no test can see it. A probe on a copy of the tree, an assertion
that such a write never changes the entry of a slot in flight, held in the
6,955 cycles of ``frontend_urgent`` and the 416 of ``frontend_random`` where
the mutant writes a slot in flight. That is review and a probe, not a proof,
and a proof needs the whole front end, because ``pud_fe_region`` alone with
free inputs can be given a slot in flight.

``make formal-fe_region`` tries that proof. It states, over the whole front
end and on the original RTL, that while a job with UL-SCH waits for its push
an entry of its slot in flight already holds what the push will write, so
that the mutant's extra writes change nothing that a scan reads. The RAM
wrappers are cut to free outputs, and a slot is freed only after its push.
Neither run decides within its limit of 25 minutes.

=========================  ================================================================
run                        result
=========================  ================================================================
PDR                        undecided, frame 40 reached with time-outs on single properties
k-induction                base case passes to depth 40, no induction proof at any length
                           up to 36
cover of a mutant write    first reached 52 cycles after reset (``reach`` task)
to a slot in flight
=========================  ================================================================

The base case to depth 40 therefore shows nothing about the mutant. The invariant is
not inductive on its own, because it rests on the calculator holding its
job's fields from the push until the next start. The target is not among
the formal jobs, and M77 stays in ``dv/mutants/known.tsv``.

``dv/mutants/draw.py`` draws lines with ``shuf`` from a unit's RTL and takes
the first operator of a fixed list that applies. The list is matched against
whole operators, outside part selects and comments, so a ``>`` is never taken
out of a ``>>`` or a ``->``, nor a ``==`` out of a ``===``. A shift is turned
the other way (``>>`` to ``<<``, ``>>>`` to ``<<<`` and back). A ``<=`` is
changed to ``<`` only where it compares. It is read as a non-blocking
assignment when it stands outside every parenthesis and brace, right after a
name or a concatenation that starts a statement. On a line that continues a
statement from the line above, a ``<=`` that could be either is left alone,
so such a comparison is never drawn. Every ``<=`` of today's RTL that the
draw reads as an assignment is one. With ``--since REV`` it draws
only from the lines changed since that revision, which is how the rows of the
governor's changes to the scheduler and to CRC and desegmentation were drawn. A unit's rows join CI once
its own tests pass. ``dv/mutants/waived.tsv`` holds the equivalent mutants
with their reasons (two at most), ``dv/mutants/proved.tsv`` the survivors
proved equivalent, each with the make target of its proof, and
``dv/mutants/known.tsv`` the survivors that still need a test or a proof. A
proved row counts only when ``run.py`` has run its proof again and it passed.
A mutant whose copy does not build, or whose test runs past its wall-clock
limit, is counted as a survivor, never as a kill: ``run.py`` looks for the
simulator's compile errors in the test's output and logs.
M37, a mutant of the HARQ combine drawn with the 4-bit storage, is proved
equal to the combine by ``make formal-harq_equiv_M37``. The HARQ rows from
M37 on were drawn over the lines changed for 4-bit storage
(``draw.py --since``). That draw took the read burst's last line
(``line_last`` in ``pud_harq_rd.v``), whose shift the list of that time
turned into ``>=>``. The row did not build, so it was dropped and the next
control line was drawn in its place (M42). M56 was later written on the same
line by the corrected list (``>>`` to ``<<``) with ``harq4_random``, the test
of the other 4-bit control rows, and that test kills it: ``pud_harq_chk``
reports reads out of block and burst order, and the memory image differs
from the reference (``python3 dv/mutants/run.py --only M56``).

The governor added rows M43 to M48 to the engine's share. M43 and M44 are the
two faults that the design review's row L5 names: the backstop fed with the
block's time stamp instead of TIME, and the time stamp taken in the cycle
before the load starts. M45 to M48 were drawn with ``draw.py``'s candidate
filter, ``shuf`` and operator list (random source ``obihiro-governor``), but
only over the engine lines that the governor added or changed, two control
and two data lines. Row M17 follows its line, which now compares with the cap.
M17, M43, M44, M47 and M48 are killed by ``engine`` and ``engine_gov``. M43
was also applied by hand to a copy of the tree and run against
``top_gov_half`` on both builds, where it fails the post-check: eight blocks
stop on the backstop at their first decision while the replay runs them to
ITER_LIMIT. Before that test no top-level run without a TIME write could
tell it apart. M46, which joins the sign flips after every write instead of
at the iteration end, passes every engine simulation, because a write that
flips a sign between a clean iteration and its decision does not occur in
them, and it is killed by ``engine_stop_proof``, the stop unit's proof run
as a test. M45, which
rewrites the backstop time in every step but step 4, passes every engine
simulation, because it differs only in the first steps of a load and before
the first load. It is proved equal to the governor wherever the engine reads
the backstop time by ``make formal-engine_equiv_M45`` (under Governor
arithmetic), and its row is in ``dv/mutants/proved.tsv``.

Soft outputs added rows M57 to M62 to the engine's share, drawn by
``draw.py --unit engine --test engine_soft --control 3 --data 3 --since`` the
revision before the soft path, so only its lines were candidates: three in
the packer's control and data, two in the soft copy's saturation and one in
the packer's filler gap. ``engine_soft`` kills all six (``python3
dv/mutants/run.py --only M57 M58 M59 M60 M61 M62``). M57, a line pushed into
the output FIFO out of reset, is caught by ``pud_engine_soft_chk`` as a push
into a full FIFO. M58 and M59, the saturation bounds, and M62, the filler gap
taken as pending when F is 0, give soft lines that differ from the reference.
M60, the end taken in place of other steps, gives packets of the wrong
length, and M61, a column step backwards, unknown data on the stream. M57,
M61 and M62 follow their lines, which moved when the packer's step was
re-timed, and M43 follows its line in the engine.

``make test-mutant_draw`` runs the pytest cases of ``dv/mutants/``. They give
the draw a line for every operator of the list and compare the result with
the expected text. Lines with non-blocking assignments, part selects and
longer operators must come back unchanged or with only their comparison
changed. Every case and its mutant must compile in slang, and the mutant of
every line of ``rtl/`` that the draw can take must differ from it in one
token only. Every row of ``mutants.tsv`` must name a file and line that still
reads as its old column (the line that ``run.py`` would follow is not
enough), its new column must be what the list gives (except M43 and M44,
which were written by hand), and its unit and test must be known to
``make mutants``. The test also checks ``run.py``'s lookup of a moved line.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

These are faults planted on purpose in a copy of the tree, in a check and
not in the design, to show that the check can fail. None of them is in the
project.

==========================  =======================================================  ==========================================================
check                       deliberate test bug in the copy                          outcome
==========================  =======================================================  ==========================================================
``tb_engine`` read slots    the monitor's test of the first-slot flag tied to 0,     ``engine`` fails: no iteration with every row active was
                            so no iteration is ever counted                          measured, for either graph
``mutant_draw``             ``>>`` taken out of the draw's operators, so that a      ``mutant_draw`` fails 14 of 97 cases: the shift cases, slang
                            shift reads as two ``>`` as it did before                on ``>=>``, the RTL lines with a shift, and row M56
``mutant_draw``             every ``<=`` read as a comparison                        ``mutant_draw`` fails 17 of 97 cases: the assignment cases,
                                                                                     slang on ``x_reg < b;``, and the RTL lines that start with
                                                                                     an assignment
``mutant_draw``             row M23 back at line 507, where its text no longer is    ``mutant_draw`` fails the row check on M23
==========================  =======================================================  ==========================================================

Layout
------

``make pnr`` takes each unit alone through synthesis, placement and routing
on the ASAP7 PDK at 400 MHz, from one configuration (``syn/config.mk``) and one
SDC (``syn/constraint.sdc``). ``make pnr-<unit>`` runs a single unit, and its
figures land in ``summary.txt`` in the unit's build folder. Units are laid out
whole, at the large build's default parameters. The slow corner (WC) drives
placement and the clock tree, and both the slow and the fast corner (BC) are
repaired and reported. Every port except the clock, the reset included, has
a minimum delay of 20 ps and a maximum delay of 500 ps. Up to the clock tree
these delays refer to the ideal edge of ``clk``. After it they refer to the
clock pin of the unit's median register by insertion delay
(``syn/port_clock.tcl``), because a partner on the same clock tree sees the
clock as late as the registers behind the ports do. Setup and hold are
repaired only once the delays are set that way. The report names the
reference register and gives, for each corner and check, the worst input,
output and reset path with its start and end.

A unit passes when all of the following hold:

* every net is routed, and the router reports no DRC violation,
* setup and hold slack are not negative at either corner, with extracted wires,
* every port has both a minimum and a maximum delay in the final constraints,
* the routed netlist is proved equal to the RTL, with the RTL free to power up
  in any state,
* a testbench passes on the routed netlist from unknown values, with the cell
  models and a bound checker from ``dv/gates/`` that asserts every control
  output is known once reset ends. This is the unit's own testbench, built
  with ``PUD_NETLIST`` defined, which leaves out the few checks that need
  internal state. In ``tb_regs`` these are the bound checker's stale-event
  switch and the saturation of a counter preset near its top, and in
  ``tb_harq`` the count of write commands that ``harq_write_wait`` makes. The
  HARQ netlist runs ``harq_r1``, every reset and quiesce case, ``harq4_r1``
  and ``harq4_quiesce``, where the testbench takes the read bursts still open
  at the AXI port in place of the reorder buffer's outstanding flag.

Memory macros are placed in rows along the bottom and the top of the core, and
M5 is blocked over the pin edge of each macro so that the router reaches the
pins along M4. After the clock tree we repair hold to 10 ps, in up to three
passes that may each add as many buffers as there are cells, because the
flow's own repair stops at a fifth. The clock uncertainty of 50 ps also counts
for hold, and an output whose register sees the clock earlier than the
reference register needs added delay to hold at the partner, so units with
many ports or short register-to-register paths need many hold buffers.

A read past the end of a vector is a case the equivalence check cannot close.
It is x in simulation and a free choice in synthesis, so if any state reaches
it, even one that only a power-up without reset gives, the netlist and the RTL
differ. Synthesis warns of every such read, and the FIFO and RAM wrappers
give it none. A FIFO pointer past the last entry wraps on its next step, a
read of an array whose entries are not a power of two goes through a mux
padded with copies of real entries, and a RAM with one row of macros has no
row register at all.

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 7 15 15 5 10 12

   * - unit
     - synthesized cells
     - routed cells
     - macros
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - DRC
     - equivalence
     - netlist test
   * - ``pud_cb_sched``
     - 5,036
     - 10,415
     - 0
     - +552.5 / +26.9
     - +1015.9 / +8.4
     - 0
     - proved
     - passed (``cb_sched_e2`` without and with ``+preempt``)
   * - ``pud_regs``
     - 17,686
     - 25,186
     - 0
     - +1023.8 / +55.6
     - +1276.5 / +8.7
     - 0
     - proved
     - passed (``regs``)
   * - ``pud_ingest``
     - 16,088
     - 22,218
     - 0
     - +1073.0 / +54.0
     - +1261.1 / +8.5
     - 0
     - proved
     - passed (``ingest``)
   * - ``pud_harq``
     - 38,858
     - 58,431
     - 25
     - +572.6 / +21.1
     - +1197.7 / +8.3
     - 0
     - proved
     - passed (``harq_r1``, every reset and quiesce case, ``harq4_r1``, ``harq4_quiesce``, both parking cases)
   * - ``pud_uci_demux``
     - 53,725
     - 76,581
     - 0
     - +906.2 / +61.8
     - +1205.8 / +9.5
     - 0
     - proved
     - passed (``uci_demux``)
   * - ``pud_crc_deseg``
     - 8,861
     - 13,194
     - 4
     - +466.2 / +57.4
     - +1211.1 / +9.1
     - 0
     - proved
     - passed (``crc_deseg``)
   * - ``pud_frontend``
     - 49,053
     - 69,664
     - 5
     - +560.5 / +8.3
     - +1173.8 / +2.4
     - 0
     - proved
     - passed (``frontend``, ``frontend_urgent``)
   * - ``pud_uci_rr``
     - 73,028
     - 115,080
     - 128
     - +682.6 / +31.3
     - +1145.6 / +5.2
     - 0
     - proved
     - passed (``uci_rr_mixed``)
   * - ``pud_ulsch_rr``
     - 42,680
     - 69,664
     - 64
     - +887.0 / +83.0
     - +1233.7 / +11.0
     - 0
     - proved
     - passed (``ulsch_rr_large``)
   * - ``pud_ldpc_engine``, 32 lanes
     - 80,044
     - 142,309
     - 53
     - +300.0 / +63.1
     - +1103.8 / +18.2
     - 0
     - proved
     - passed (``tb_engine`` on the ``lanes32_soft`` suite)

Routed cells leave out fill and tap cells, and every run used seed 7. Every
row is a run on the RTL as it is now, and every unit passes. ``pud_uci_rr``
repairs hold to 30 ps, ``pud_ulsch_rr`` to 25 ps and the engine to 40 ps
(``syn/config.mk``), because routing took up to 12 ps off the placed figures
of the first two at 10 ps, and up to 25 ps off the engine's at 25 ps. Several
units end hold repair at the fast corner a few ps short of the margin that the
repair aims at, down to 2.4 ps in the front end, but none is negative. The
scheduler's 2,524 ports need a die edge of about 250 um, so it is laid out at
14% utilization (``syn/config.mk``). The engine (``pud_ldpc_engine``, about
517,000 cells at 384 lanes) is laid out at 32 lanes, as the section below
describes, and the top is laid out unit by unit.

The port paths of the same runs are below. The reference register's insertion
delay is that of the slow corner. Each kind of path gives its worst setup
slack at the slow corner and its worst hold slack at the fast corner, and the
last column names the port path with the least slack of all twelve (two
corners, setup and hold, three kinds). The output kind takes every path to an
output, so a path from an input or from the reset to an output counts twice.

.. list-table::
   :header-rows: 1
   :widths: 14 9 13 13 13 38

   * - unit
     - reference insertion (ps)
     - input, WC setup / BC hold (ps)
     - output, WC setup / BC hold (ps)
     - reset, WC setup / BC hold (ps)
     - least slack of the port paths
   * - ``pud_cb_sched``
     - 130.8
     - +552.5 / +8.4
     - +552.5 / +8.4
     - +896.2 / +21.7
     - BC hold input, ``s_ld_data[234]`` to ``m_ld_data[234]``
   * - ``pud_regs``
     - 149.0
     - +1105.3 / +11.0
     - +1105.3 / +15.1
     - +1124.2 / +13.3
     - BC hold input, ``close_slot[3]`` to ``u_comp.got_reg[14][6]$_SDFFE_PP0P_/D``
   * - ``pud_ingest``
     - 156.9
     - +1129.3 / +10.9
     - +1073.0 / +16.5
     - +1073.0 / +14.7
     - BC hold input, ``s_ijob_data[0]`` to ``u_job_fifo.mem[1][0]$_DFFE_PP_/D``
   * - ``pud_harq``
     - 329.7
     - +572.6 / +10.0
     - +903.4 / +18.7
     - +897.0 / +35.1
     - BC hold input, ``s_cbl_data[66]`` to ``u_cbl_fifo.mem[1][66]$_DFFE_PP_/D``
   * - ``pud_uci_demux``
     - 225.1
     - +1182.8 / +11.0
     - +942.2 / +21.9
     - +942.2 / +26.2
     - BC hold input, ``s_beat_data[80]`` to ``u_route.u_beat_fifo.mem[3][80]$_DFFE_PP_/D``
   * - ``pud_crc_deseg``
     - 225.7
     - +833.0 / +10.0
     - +466.2 / +18.0
     - +1003.3 / +18.2
     - BC hold input, ``s_dec_hdr[5]`` to ``u_pack.in_cb_reg[1]$_DFFE_PP_/D``
   * - ``pud_frontend``
     - 298.2
     - +560.5 / +2.4
     - +891.3 / +14.8
     - +891.3 / +26.4
     - BC hold input, ``m_axi_desc_rdata[47]`` to ``u_fetch.g_reg[2][15]$_DFFE_PP_/D``
   * - ``pud_uci_rr``
     - 546.8
     - +682.6 / +29.4
     - +826.2 / +27.6
     - +764.7 / +36.9
     - BC hold output, ``u_out.main_data_reg[75]$_DFFE_PP_/QN`` to ``m_axis_tdata[19]``
   * - ``pud_ulsch_rr``
     - 329.9
     - +1304.9 / +25.2
     - +1006.9 / +21.4
     - +1006.9 / +41.2
     - BC hold output, ``u_cbuf.u_out_fifo.mem[2][8]$_DFFE_PP_/QN`` to ``m_cbl_data[8]``
   * - ``pud_ldpc_engine``, 32 lanes
     - 369.8
     - +300.0 / +35.2
     - +767.4 / +36.0
     - +688.6 / +46.5
     - BC hold input, ``s_cmd_data[17]`` to ``u_cmd_fifo.mem[1][17]$_DFFE_PP_/D``

Synthesis
---------

``make synth BUILD=large`` and ``make synth BUILD=small`` synthesize the whole
``pud_top`` at the slow corner of the ASAP7 RVT cells against
``syn/constraint.sdc`` (2.5 ns), with the memory wrapper's arrays placed as
macros. Each run gives two worst setup slacks: that of the netlist as
synthesized, where every net is still unbuffered, and synthesis's own estimate
of the layout, which adds wires, the clock tree and the buffers that
placement will insert. The log lists every endpoint that fails the first,
four paths of each kind by the estimate and the worst path from the reset,
which has the budget of every other input and no timing exception. It ends
with the reset probe: the reset arrives 400 ps later, about where the
estimate's buffer tree delivers it to logic, and every endpoint from it with
less than 80 ps is listed.

=====  =========  =========  ==========  ===============  ============================
build  cells      registers  unbuffered  layout estimate  reset probe below 80 ps
=====  =========  =========  ==========  ===============  ============================
large  1,554,400  304,459    +150.1 ps   +48 ps           7 endpoints, least +34.9 ps
small  955,085    188,143    +68.7 ps    +69 ps           166 endpoints, least +26.5 ps
=====  =========  =========  ==========  ===============  ============================

On the large build the worst path before buffering ends at a UCI rate
recovery triangle's lane start, and by the estimate it runs from the
register file's TIME into an engine stop unit's syndrome iteration count.
On the small build the worst path before buffering runs from the
completion FIFO's head into the entry that it loads, and by the estimate
from an engine soft packer's fill level to its distance to the filler gap,
whose RTL did not change. That estimate is below the +79 ps that this build
had before the reset was timed as an input, as the known issues say. The
probe's endpoints are a UCI rate recovery flush row and two CRC pack stage
counts on the large build, and the front end's HARQ block address, the
write addresses of one UCI rate recovery's segment banks and one CRC pack
stage count on the small build.

Every valid and ready of the block is low in reset, as the requirements ask,
so the reset reaches logic through every handshake, and its buffer tree,
whose depth follows the size of the whole design, sets the margin of many
paths. A change in one unit can therefore move a path in another by tens of
ps, and a path that passes with room in its unit alone can fail at the top.
Every path that failed, or came near 80 ps by the estimate or the probe, was
cut in the RTL, never by relaxing the clock: alternatives formed from
registers with the late handshake selecting one at the end, wide enables
taken off the handshake where a register may load whenever it is free, and
kept copies of a register that drove too many loads. Every change kept every
port event in its cycle (Runs of the whole-top timing mends). The paths that
failed on this and earlier trees, and their fixes, were:

=====================================================  ==================================================================
path                                                   fix
=====================================================  ==================================================================
front end calculator, derived fields to the divider    one operation per step, the RV factor and the operands registered a step early
UCI rate recovery, triangle column to row bounds       a window of column ends kept modulo 1024, so a chunk only subtracts registered values
UCI demultiplexer, class payload to pick counter       each rule split into a table stage and a select stage
ingest plan to the demultiplexer's job FIFO            queue readies tracked a cycle ahead, class totals formed over two cycles
engine, channel buffer and read registers              one compare per step, kept copies of the ROM address and the graph bit
UL-SCH code-block buffer and intake                    forwarding decided a stage early, remainder taken off the borrow chain
HARQ combine decision to the line skid buffer          a two-entry FIFO in front of the combine, so the decision moves pointers only
CRC and desegmentation, fill level to the accumulator  kept copies of the fill level per accumulator slice, job flags decoded at the input register
front end's record FIFO to the planner's offset add    a register slice on the symbol records at the ingest's input
UCI rate recovery flush, queue head to row lengths     head registers beside the row registers, both next lengths side by side
UL-SCH intake, lane offset to rotation                 the rotation chosen among values formed side by side
front end fetch, symbol words to the spacing products  products registered in halves, the UL-SCH LLR total kept as a running sum
HARQ block table pointer and read ID to the combine    block fields at the combine pointer kept in registers, the reorder RAM addressed from kept copies
UCI rate recovery fold, position to its rotation       four one-hot copies of the position, the rotation and the lane codes as AND-OR trees, the job fields loaded while the fold is empty
UCI rate recovery flush, read address to 16 banks      four kept copies of each phase's address, one per four banks
common FIFO, push to every storage enable              the free entry loads in every cycle with room, the push steps the pointer and picks the level's step
completion FIFO, quiesce force to 2,048 record bits    the register file's own FIFO, whose free entry loads from registers
HARQ counts behind reset-gated handshakes              +1 and -1 kept from the register, the handshake picks one; the resume count a cycle after its decision, the split comparing the decision held
HARQ reorder buffer row to the combine data            four RAMs and eight kept row copies, one per 32-byte slice
CRC and desegmentation pack stage, ready to fields     next values from registers, the advance from eight kept copies of the word valid
ingest symbol start to the Gold state select           the symbol start held in a register with a kept copy, both states stepped before the select
scheduler offer to the command mux and dispatch        each source's dispatch, SOFT and engine order formed from its own fields and registers, the offer picks the result
front end command output, ready to 185 enables         ten groups, each enabled from a kept copy of the valid flag
UCI demultiplexer beat former, start to payloads       payload registers load in every cycle of a job
engine soft packer, fill level to the position         the position, fill and distances after the take formed for each of the four choices
=====================================================  ==================================================================

A run takes about 2 minutes and 5.5 GB (large) on four threads. Neither
build runs in CI.

The engine with its soft path was synthesized alone (``make synth
SYNTH_TOP=pud_ldpc_engine SYNTH_F=rtl/engine/engine.f``): 566,820 cells, of
them 109,902 registers, and 607 macros, with +146.3 ps before buffering and
+209 ps by the layout estimate. The soft buffer adds 48 ``fakeregfile_128x64``
(13,209 um2). The first run of the soft path had +66 ps both ways. Before
buffering its worst path ran through the packer's step, which subtracted the
lane from Zc, compared, added the take and compared with Zc again, so the
lanes left in the column became a register and the column end is now
compared beside the take. By the estimate its latest path ran from the output
buffer's load enable to the ``idle`` port, the end of that enable's fanout
tree, so ``idle`` now takes a kept copy of it. The soft path's own idle is
registered as well. With both, the latest path by the estimate is again in the
backward shift network, in RTL that the soft path did not change.

Gate-level runs
---------------

``make gates BUILD=small`` runs two tests on the synthesized netlist of
``pud_top``, which it synthesizes first if the RTL is newer. The simulator
takes the kit's cell models without timing and the macro models of
``dv/models/``, and starts every register and memory at x. The bound checker
``dv/gates/pud_top_known.sv`` holds in both:

- from the second clock edge of a reset, every valid and ready output and
  ``irq`` is 0;
- out of reset, every valid and ready output and ``irq`` is 0 or 1 in every
  cycle;
- while a valid is high, the ID, length, size, burst, strobe, keep, last and
  response fields of its channel are known.

The checker prints the number of cycles that it checked, and the target fails
when that line is missing or shows no cycle, so a checker that was never bound
cannot pass.

=====================  ==============================================================================
target                 case
=====================  ==============================================================================
``gates-top_smoke``    the ``top_smoke`` job (BG2 Zc = 52 with all three UCI classes) bit for bit against the model
``gates-top_reset``    reset from x with idle inputs and a register read, then 2,000 cycles of random known inputs (responses with nothing outstanding, LLR beats with no job, random readies), a second reset among them, and a last register read
=====================  ==============================================================================

Both targets pass at seed 7 on both builds, on the netlists of the
synthesis table above.

========  =========================================  ===============================================
build     ``gates-top_smoke``                        ``gates-top_reset``
========  =========================================  ===============================================
large     1,373 cycles                               15 cycles in reset, 4,405 after
small     1,679 cycles                               15 cycles in reset, 4,405 after
========  =========================================  ===============================================

Two faults were planted in copies of the small netlist to show that the runs
can fail. The AXI4-Lite ``bvalid`` register, made to hold its own value, fails
``gates-top_reset`` on its first cycle out of reset, and one inverted bit of
the TB stream fails ``gates-top_smoke``. CI runs neither target.

Engine layout at reduced lanes
------------------------------

The engine is far past the size that one layout run takes, so
``make pnr-engine_lanes`` takes ``pud_ldpc_engine`` through the unit layout
flow at 32 lanes (``ENGINE_PNR_LANES``), from the same configuration and SDC
as the other units. It hands the flow the engine's top, its file list and the
lane count, and then runs the same stages as ``make pnr-<unit>``: synthesis,
layout, the equivalence check, the unit test on the netlist and the report.
The engine's hold is repaired to a 40 ps margin instead of the 10 ps of the
other units (``syn/config.mk``), because routing and its setup rebuffering
took up to 25 ps off the placed figure of a check-row register file's write
pins. At 25 ps of margin the run after the shift networks' lifting size
registers were kept ended at -0.0 ps at the fast corner. The netlist
test runs ``tb_engine`` with ``PUD_NETLIST`` defined, which leaves out the
read slot count and the forwarding counts that read the engine's registers by
name, on the ``lanes32_soft`` vectors of ``dv/engine/gen_vectors.py``: twelve
blocks of both graphs at lifting sizes from 2 to 32, some with a row subset,
with early stop by syndrome and by CRC, every other one with SOFT, against
the model bit for bit, soft lines included. One
output buffer of release 1.0's routed netlist, changed to an inverter in a
copy, failed it with 37 beat errors. The run at seed 7 of the engine with the
soft path (``make pnr-engine_lanes``) gave these figures, next to those of
the engine with the governor and the kept lifting size registers before it
(``lanes32`` suite, without SOFT) and release 1.0's.

===============================  ==========================  ==========================  ==========================
figure                           with the soft path          with the governor           release 1.0
===============================  ==========================  ==========================  ==========================
synthesized cells                80,172                      67,319                      62,200
routed standard cells            149,250 (no fill or tap)    123,531 (no fill or tap)    102,163 (no fill or tap)
macros                           53 ``fakeregfile_128x64``   49 ``fakeregfile_128x64``   49 ``fakeregfile_128x64``
WC setup / hold                  +184.8 ps / +66.3 ps        +370.9 ps / +79.6 ps        +659.0 ps / +51.5 ps
BC setup / hold                  +933.7 ps / +14.0 ps        +980.4 ps / +21.5 ps        +1086.5 ps / +11.0 ps
unrouted nets, router DRC        0, 0                        0, 0                        0, 0
equivalence                      proved                      proved                      proved
netlist test                     passed, 12 blocks, 6 soft   passed, 12 blocks           passed, 12 blocks
layout time                      14.7 min on four threads    3.5 min on four threads     5.9 min on four threads
===============================  ==========================  ==========================  ==========================

The run with the reset timed and the port delays referred to the reference
register is the engine's row of the layout table (142,610 routed cells,
+388.4 / +55.5 ps at WC and +1171.5 / +13.9 ps at BC), whose longest path also
starts at ``time_now``, where the input delay now adds to the reference's
insertion delay of 368 ps. The setup slack is lower than the release's
because the engine alone takes ``time_now`` as a port with 500 ps of input
delay. The longest path now starts
at that port and ends at a queue address register of the check-node unit,
after the backstop compare. An earlier layout of the governor could not be
checked for equivalence (no answer, no relation between the registers found),
while synthesis took register bits of the governor as constants, some of them
in registers without a reset. With every governor register reset and sized to
the values it can hold, synthesis keeps only the five low bits of
``n T_LOAD`` as constants in the governor, and the check closes.

With the soft path the slowest path at WC is still that one, from
``time_now`` through the backstop compare to the queue address register, in
RTL that the soft path did not change. It lost 186 ps against the run before,
as the die grew from 53,113 to 60,659 um2 with the soft buffer's four
macros, the output FIFO and the copy's data register, and its wires grew with
it. The hold minimum at BC, 14.0 ps, is on a write data pin of a soft buffer
macro, fed from the copy's data register.

Runs of the front end's part of preemption
------------------------------------------

The front end's URGENT bit, region check and resume records, on main with
the other units' preemption ports still tied off, at seed 7 unless the row
says otherwise.

run                                            result
=============================================  ==========================================================================
``make lint``, ``make elab``                   both builds clean
the three earlier front-end tests              ``frontend``, ``frontend_rate`` and ``frontend_random`` pass, the rate run at 64.0 cycles a job as before
``make test-frontend_urgent``                  passes at seeds 1 to 9, 11 and 12 (seed 10 stops in the generator, see the known issues). At seed 7, 11 URGENT jobs with blocks are served as URGENT and 12 without preemption, and 148 park events, 19 of them while rcmd is held, bring 103 rcmd and 121 rblk records, 20 more dropped by quiesce
coverage of the two front-end benches          ``python3 dv/coverage/run.py --only frontend frontend_urgent``: every line and branch of ``pud_fe_region`` and ``pud_fe_resume``, 19 of 19 cover points, under Verilator, in a partial run that is not the coverage figure
``make synth`` of ``pud_frontend``             48,749 cells and 12,249 registers, against 30,334 and 6,862 with the preemption ports tied off. Worst setup slack +280 ps before buffering (+285 ps before), on a path from the calculator's AXI error flag into the ljob queue, which preemption did not change, and +320 ps by the estimate (README). The slot tables hold about 3,800 of the new registers
``make pnr-frontend``                          closes at WC and BC, equivalence proved, netlist test of the main and the URGENT case passed (table under Layout). The worst WC setup path runs from the ``ring_head`` input to the descriptor read address, through logic that preemption did not change
``make trace-release``                         all sixteen pairs of traces equal those of the release 1.0 RTL, from 219 transfers to 24,923
=============================================  ==========================================================================

Not run for this part: the top-level URGENT tests, which need the other
units' parts, ``make coverage`` and ``make mutants`` as a whole, and no
mutant row was drawn in the new front-end files.

Murphi models
-------------

``make model-harq`` runs the three Murphi models of ``model/murphi``, whose
README gives what each one holds and leaves out. The pipeline model of the
HARQ ordering now also parks a job, pins it and resumes it, clock by clock,
with a younger job on the same lines. The parking model follows whole code
blocks through the front end, the scheduler and the HARQ manager, with three
jobs, two HARQ regions, two read IDs, one engine and a park ring of up to
one slot. Each rule that the preemption chapter needs against a deadlock or
a lost write-back is a constant of the model, and the target also runs a
copy with each rule weakened, which must fail with the error it names.
Every model run stays under five minutes, but the whole target, with its
ten weakened copies, took 432 s on two threads.

==================================================  ===========================================================================
run                                                 result
==================================================  ===========================================================================
``harq_msg``                                        passes, 2,360 states
``harq_pipe`` with parking                          passes, 16,340 states in 41 s. Pinned at the last B response instead,
                                                    the resume read returns the younger job's values
``harq_park``, every rule on                        passes, 3,741,898 states in 56 s on two threads, with the push, the
                                                    URGENT count and the pbits as steps of their own
``harq_park`` without ``resume_hold``               deadlocks: U's record takes a resume ID before U is counted, L is
                                                    resumed at once, and U waits behind L on the ld stream
``harq_park`` without a NO_PREEMPT rule             deadlocks, for each of the three rules: same process base, two jobs on
                                                    one base ahead, HARQ4 blocks ahead with no park slot
``harq_park`` with the chapter's earlier rules      park ring rule only for PARK_BLOCKS of 0, and read IDs split only while
                                                    parked: each deadlocks. Pin at the last B: the resume read returns a
                                                    younger job's values. Fixed pin range: a younger write waits for
                                                    another block's resume
==================================================  ===========================================================================

Known issues
------------

Each line is a target that is missed or a weakness found by a probe or by
review. ``KNOWN_MISSES`` lists no test on either build,
``FORMAL_KNOWN_ISSUES`` names no proof job, and ``dv/mutants/known.tsv`` holds one survivor (M77).

=====================================================  ==================================================================================
item                                                   reason
=====================================================  ==================================================================================
fixed-point loss at BG2 Zc = 52 (``make ber``)         Met with little margin: 0.176 dB (95% interval 0.161 to 0.191) at seed 1, 0.184 dB (0.165 to 0.199) at seed 2 and 0.178 dB (0.159 to 0.192) at seed 3, against 0.2 dB. The interval is a paired bootstrap and leaves out the bias of interpolating between grid points 0.1 dB apart. Stale reads at 18 rows cost most of the loss, because columns 0, 1 and 11 are read by nearly every layer. Joint schedules with 34 stale reads per iteration instead of 48, one weighted on those columns, and a 9-cycle loop in the model bought no BLER, so the schedule is unchanged.
UCI rate recovery macro use                            Each instance places 128 register-file macros, 384 for the three, against the aim of 96, half of the 192 that release 1.0 placed. The segment buffer holds two entries a word in 64 ``fakeregfile_32x46`` (34 of 46 bits used), but the 64 staging banks stay one ``fakeregfile_64x64`` each (8 of 64 bits used). The ingest writes up to 16 LLRs of up to four columns in one cycle, whose rows can lie any distance apart, and over every run of up to 16 positions and four columns, which includes every chunk it can form, only 34 of the 2,016 pairs of staging banks are never written at two addresses in one cycle, so no two banks can share a word. Reaching 96 needs a new staging organization (words of several rows or columns behind write masks or a write-combining stage), which has not been designed.
hold buffers                                           Inputs have a 20 ps minimum delay and hold carries 50 ps of uncertainty, so hold repair doubles the cell count of ``pud_cb_sched`` (5,036 cells after synthesis, 10,415 routed) and adds half to ``pud_harq``. ``pud_uci_rr``, the engine and ``pud_ulsch_rr`` repair hold to 30 ps, 40 ps and 25 ps instead of 10 ps, because routing took up to 12 ps off the placed figure, and up to 25 ps off the engine's. The front end, the UCI rate recovery, the HARQ manager, the scheduler, the ingest and the register file end at +2.4, +5.2, +8.3, +8.4, +8.5 and +8.7 ps at the fast corner, short of the 10 ps the repair aims at, but none is negative.
port delays after the clock tree                       After the clock tree every unit's port delays refer to the clock pin of its median register (``syn/port_clock.tcl``), so a partner is taken to sit on the same clock tree at that insertion delay, and the 50 ps of uncertainty must cover the skew between them. A partner whose registers see the clock earlier or later by more than that is not covered. Before the clock tree the delays refer to the ideal edge.
engine netlist width                                   The engine is laid out and run as a netlist only at 32 lanes (``make pnr-engine_lanes``), so its netlist test covers lifting sizes up to 32. Larger sizes run in RTL only, and the whole top runs as a netlist only in ``make gates``.
engine stop bound proof                                The stop unit's decisions, with the cap and the backstop, are proved for every iteration limit (``engine_stop``), but the whole engine's bound only for small blocks at 32 lanes: BG1 at 4 rows with one iteration and BG2 at 4 to 6 rows with up to two (``engine_bound``, 236 steps). Larger blocks need a depth beyond CI's time and are checked by ``pud_engine_stop_chk`` in every simulation. The proofs hold the cap between MIN_ITER and ITER_LIMIT, and the governor's own proof gives its value (governor arithmetic proof, below).
soft path in the stop bound proof                      ``engine_bound`` reads the soft copy and packer but its commands never set SOFT and its soft stream is always ready, so the wait of a SOFT block for the soft buffer is not in the proved bound. ``pud_engine_stop_chk`` takes that wait as an event of its own in every simulation, and ``pud_engine_soft_chk`` checks the copy's order and the buffer's occupancy there.
soft packer pace                                       The packer gives one line a cycle only when Zc is a multiple of 32 from 64 up (two cycles more at the filler gap). At other sizes a line that crosses a column boundary takes a second step, and below 32 a line takes one step per column piece, as the engine chapter's table gives. These blocks are short, so no rate target depends on them, but a soft stream of many small blocks runs below one line a cycle.
HARQ region after a failed write                       A failed HARQ write is not retried and software must restart the process, as the interface chapter says. The testbench's memory writes SLVERR bursts and drops DECERR ones, which is one memory's behaviour, not a check of the block.
front end job pace                                     At best one job per 64 cycles, the length of a descriptor burst, so jobs with fewer LLR beats still leave the input idle between jobs. The front end chapter gives that pace for the front end alone, once seven reads are outstanding, and the front end is the same in both builds. Neither that chapter nor the interface chapter states a job pace at the LLR input for either build, and the limit of 128 cycles a job in ``top_short_jobs`` is not a stated figure, so no small-build variant was added. At seed 7 the short-job run takes 85.0 cycles a job on the large build, with 2,856 of its 2,980 stall cycles on job-start beats, and 154.8 cycles a job on the small build (run by hand), with 841 of its 4,976 stall cycles on job-start beats. The small build's figure is therefore set mostly inside the jobs, and ``top_short_jobs`` runs on the large build only.
reset without quiesce                                  After a reset of the block alone, a late R beat is taken as data once its ID is reused, so the interconnect must be reset with the block, as the interface chapter requires.
BG2 at Zc = 2                                          A PUSCH TB cannot segment to Zc = 2 at BG2, so that size is tested at unit level only.
4-bit HARQ order proof                                 The HARQ proofs hold HARQ4 low, because the harness's memory tags are 8-bit values. The order and data of 4-bit combines are checked only in simulation, by ``a_ld_order`` in ``pud_harq_chk`` and the ``harq4_*`` tests.
governor arithmetic proof (``engine_gov``)             Every lemma is proved unbounded on both builds, but for the governor alone and with the block count formed for one or two engines only. The engine proofs (``engine_stop``, ``engine_bound``) still take the cap and the backstop time as free values between MIN_ITER and ITER_LIMIT, so the chain from the formula to a decision is closed by composing the proofs on paper, and in simulation by ``pud_engine_gov_chk``. Yices did not decide lemma 27 (the last partial product) in 240 s, Bitwuzla did in 43 s, so that lemma depends on one solver.
governor engine count                                  The engine forms ``ceil((C - r) / ENGINES)`` for one or two engines only. A build with a third engine needs that step extended.
governed engine choice                                 The scheduler's choice by ``start_eta`` is checked in its unit test against a behavioural engine that reports the sum of its own drawn decode times, and its proof runs with free estimates. Whether the real engine's ``start_eta`` makes the choice good is left to the engine's tests and the top-level overload runs, which these units' tests do not include.
release 1.0 comparison outside CI                      ``make trace-release`` compares every port transfer of eight top-level tests on both builds with the release 1.0 RTL, but it needs the repository's history and doubles the run time, so CI does not run it. A change that moves a port by a cycle is therefore caught only when the target is run by hand, as it was for this tree (Runs after release 1.0).
output backpressure bound                              ``dv/tb/stall_bound.py`` bounds the input for a held TB stream and for a held UCI stream of every class, on runs without error flags. It writes no bound for an oldest job whose polar payload has two segments, because the testbench counts only the beats of the packet at the head of the stream and cannot tell segment 0 from segment 1. A stall with such a job oldest would fail for want of a bound, and no test holds one. The interface chapter adds up the places of a held TB stream and a held polar stream only. For payloads of 1 to 11 bits they come from the UCI rate recovery chapter, which does not say outright whether the job in the accumulators counts against the two result entries. The bound takes it that it does, and every run so far takes exactly that many beats. No test holds a stream that mixes polar and fold jobs or has jobs without a payload of the class, so those parts of the bound have not run.
release traces                                         ``make trace-release`` runs the release RTL under this tree's testbench, with the release tree's checkers and memory models. It shows only what the eight listed tests reach (the two smallest lifting sizes among them, added with preemption because the scheduler's park decision meets the HARQ combine soonest on blocks of one or two lines), and a change in the testbench's own timing moves both runs alike, so it cannot show one.
whole-top synthesis                                    Both builds meet the clock before buffering and by synthesis's layout estimate, but ``make synth BUILD=small`` gives +69 ps by the estimate, on an engine soft packer's path from its fill level to its distance to the filler gap, whose RTL did not change, below the +79 ps that this build had before the reset was timed as an input. Its best figure on the trees of this work is +127 ps, with a rewrite of that packer's step that left the large build at +8 ps by the estimate and -146.0 ps before buffering, so it was not kept (Runs of the whole-top timing mends). After two rounds of re-timing the margins still move by 50 ps and more between runs whose RTL differs only in other units, because the reset reaches logic through every reset-gated valid and ready, and its buffer tree follows the size of the whole design. The reset probe lists 7 endpoints below 80 ps on the large build and 166 on the small one, the least +26.5 ps at the front end's HARQ block address. The large build's estimate of +48 ps is below the aim of 50 ps.
front-end catch-up under quiesce                       A resumed block whose command went to an engine before a quiesce still needs its HARQ block record, so the front end goes on building those records under quiesce (front end chapter). ``frontend_urgent`` meets that case at seed 7, but no top-level test quiesces with a resumed command ahead of its block record on purpose, so the HARQ manager's side of it (streaming zeros for that block) has run only in the HARQ unit bench.
py3gpp limits                                          ``nrLDPCEncode`` picks the wrong set index for BG2 at small K, and py3gpp's polar functions lack puncturing, shortening and the triangular interleaver, so those paths are checked only against the model.
Reed-Muller classes over few LLRs                      The front end rejects a polar class whose E is below K + n_PC (front end chapter, Descriptor checks), but it accepts a Reed-Muller class of 3 to 11 bits over any G of 1 or more, even below O, which 38.212's small block codes cannot carry usefully. Nothing stops or corrupts, since the LLRs pass through and the decoder decides on what it has. No rule is specified, and the model draws such classes with G of 32 or more only.
stall allowance                                        The limits of the retransmission tests add all the extra drain cycles that the UL-SCH rate recovery chapter lists (4 on the large build, 1 on the small one), which that chapter says can overlap, so a fault that costs fewer cycles than the overlap passes. The first job of each test is not checked, because its stall includes the first descriptor fetch (233 to 247 cycles at seed 7).
stall limits at the threshold                          ``top_retx_stall``, ``top_h4_retx_train_low`` and their 70% variants run under the random memory where the R channel is loaded to its rate, at which the keep-up figure gives no stall bound for a memory whose latency varies (Retransmission trains, above), yet they keep their stall limits. They pass at seeds 7 and 1, and another seed could fail with a stall that the specification allows. Only ``top_retx_train`` and ``top_retx_train_mem70`` have lost the limit.
loose limit of the 8-bit train at fixed 70%            ``top_retx_train_fixed70`` measures 136 and 230 stall cycles against 344, because the figure's wait for a code-block buffer is an upper estimate. A planted 16-cycle hold of job 2's start beat (``llr_start_hold``) passes there, since it falls inside that wait. The same fault fails ``top_retx_train_fixed`` and the margin trains.
soft stall bound scope                                 ``stall_bound.py --stream soft`` refuses a run in which a job with UL-SCH lacks SOFT. For a job of several blocks it takes the packet at the head to be the job's last block's, which loosens the bound by about one block (403 beats of margin in a probe of 40 two-block jobs at BG2 Zc = 208, not in the suite). ``top_soft_stall`` has one-block jobs and is held within 2 beats of the bound on both builds (1,196 of 1,198 beats large, 1,446 of 1,448 small).
deadlines near the middle                              The model estimates them from the LLR beats at 20% gaps and the block cycles without the governor. The post-check holds whatever caps the design grants to the formula, and ``--expect-middle`` fails a run whose caps all land on MIN_ITER or ITER_LIMIT, but a far wrong estimate then needs new options, not a new check.
backstop without a TIME write                          While TIME counts one a cycle, the backstop can stop a block only where the cap's numerator wraps, with DEADLINE about half the TIME range behind ``t`` (Governor checks). ``top_gov_half`` reaches it there for one case (BG2 at 4 rows, one block a job, MIN_ITER of 1). Every other deadline stop at the top level comes from a TIME write (``top_gov_time_jump``).
TIME after reset                                       The testbench reads the interface chapter as TIME holding 0 in the first cycle after reset and counting from there. ``top_gov_*`` read TIME back right after each reset and would fail on a design that starts at 1.
governed quiesce                                       ``top_gov_quiesce_mid`` replays the records and TB packets of the quiesced run, but an aborted job whose TB packet was cut after some data beats gets only range checks on CAPPED and MIN_CAP. The cut packet carries no status word, and which blocks reached the TB stream before the cut cannot be seen at the ports, so the model cannot give the two fields. At seed 7 the quiesce cut both aborted TB packets before their first data beat on the large build, and on the small build one such packet and one job without a TB packet, so the fields were checked to be 0 and the range case did not occur.
ABORT records checked one way                          Every quiesce test fails a record without ABORT whose job had a UCI packet cut or dropped, but none fails a record that carries an ABORT it did not need (every packet whole, the TB whole and nothing else in flight). The model's rule for that (``receiver.quiesced_record``) runs only in the model's own tests, because the model has no quiesce timing.
quiesce just after the last beat                       The testbench's register write takes about 3 cycles, so with ``+quiesce_delay=0`` CTRL.QUIESCE lands 3 cycles after a job's last LLR beat. The directed quiesce tests of dropped UCI packets therefore cover a delay of 3 cycles and more, not 0 to 2.
``top_quiesce_drop_csi2`` conditions                   The test runs its LLRs with 85% gaps and a memory of 20 cycles' latency, so that the TB packet, whose status beat waits for the write-back's B responses, has left before the quiesce. Under the default rates the open TB packet gives the record ABORT on its own and the CSI part 2 drop is not what the check sees.
static functions                                       Every function in ``rtl/`` that is called from more than one process is declared ``automatic``, found by a script and by reading all 45 non-automatic functions once. No lint rule in CI catches a later static function called from two processes.
4-bit loss intervals (``make ber-harq``)               The losses of 4-bit storage at BG2 Zc = 52 on seeds 1 and 2 (0.039 dB, 0.029 to 0.053, and 0.089 dB, 0.056 to 0.117) have intervals that do not overlap, because each interval leaves out the bias of interpolating between its own grid points. Both seeds and BG1 lie far below the 0.25 dB target, so the target stands as met, but an interval alone understates the spread.
preemption target's miss                               The preemption chapter asks that the run without URGENT miss the bound by several T_blk, and ``top_preempt`` takes that as more than 3 T_blk. With two engines the miss is about 8 T_blk of decoding less T_in + 2 T_blk, so at most about 3 T_blk whatever the rate, and the large build misses by 3.13 T_blk at seed 7 and at seed 1 (the small build by 7.96 at seed 7), so the large build passes with a margin of 0.13 T_blk (about 750 cycles). A longer job would widen it, but the target case is fixed at 16 blocks.
preemption check strength                              The TID, PREEMPTED, counter, latency and first-record checks failed on the RTL from before preemption, as the Preemption checks say. The ring order of records served without URGENT, the resolution of a free TID and the block order of soft packets within a job have not been seen to fail on a faulty design, because the tests are written without reading the RTL and no fault was planted for them.
SOFT with URGENT                                       ``top_preempt_p1`` runs SOFT on a long job and an URGENT job that overtakes it, with soft packets matched by TAG and block index. No test holds the soft stream while blocks park or resume. The scheduler's bench gives half of the blocks SOFT among parked and resumed ones and checks every soft packet against the order sent.
front-end resume runs                                  The limit of 16 runs of parked blocks rests on the argument in the front end chapter and is asserted by ``pud_frontend_chk`` in every simulation, but not proved. The scheduler model of ``frontend_urgent`` parks blocks at random rather than by the park rules, so it does not build the case that the argument bounds (a job whose rblk records lag while it parks again).
front-end region decisions                             ``frontend_urgent`` holds the 15 jobs before each URGENT job in flight, so that the reference's decision is exact. A decision in which a slot comes back while the scan runs, or in which some of those jobs have already completed, is not compared with the reference. The jobs 16 places back, which must not count, are.
soft signs after a syndrome stop                       The exemption of positions whose sign changed after the syndrome window is checked by the model's tests and by ``soft_check.py`` on planted cases, but no top-level test has such a position. The 56 syndrome-stopped blocks of the soft tests on each build at seed 7 had none, and neither had any syndrome-stopped block of a model sweep over BG1 at Zc = 52, 104 and 384 and BG2 at Zc = 52 and 104, at four SNRs near the knee and three seeds each. After a clean syndrome the next iteration's first writes tend to push values away from zero.
completion after the last soft packet                  The testbench checks that every soft packet of a job has been taken when its record is read, not when the record enters the FIFO, which the ports do not show. A record written a few cycles before the last soft beat is taken can pass when software reads it later.
pbit lead at the head of ``ecmd``                      The scheduler decides a block when its command is at the head of ``ecmd``, not in a queue of four that takes commands early, because such a queue moves the front end's job pushes in runs without URGENT (scheduler chapter, Park decisions). A block's pbit therefore comes at the earliest one cycle after the previous block's command went to an engine. The HARQ combine runs up to its line queue (4 lines) ahead of the scheduler, so after a block of at most 3 lines whose command still waits for an engine it can reach the next block's first line before that block's pbit. Since the HARQ manager waits for the pbit there (HARQ chapter, Decisions and line order), two one-block jobs of such small blocks back to back could lose cycles that they did not lose before. Found by reasoning. On a local merge with the HARQ manager's parking, eight such jobs back to back (``make trace-release TRACE_TESTS=tiny TRACE_MODEL_tiny="--bg 2 --zc 3 --nref 80 --jobs 8 --iter-limit 25 --snr -15"``, blocks of at most 3 lines, decoding the bottleneck) traced equal to the release on both builds, so the case was not seen, but it is not shown absent.
retire-order proof with parking                        The preemption run of ``make formal-cb_sched`` proves that blocks retire in the order sent within their bound with parks, resumes and decision stalls free, but its lines carry no block identity and ``quiesce`` is held low. It does not prove the park rules, or that lines reach the engine that holds their command (lord order against route order). The scheduler bench checks both in simulation, every pbit, lord bit and dispatch against its own model of the rules, and every decoded beat against the lines its block was given.
an announced URGENT job without blocks                 The URGENT count falls only when the LAST_CB block of an URGENT job is taken from ``ecmd``. A ``urgent_valid`` whose job never sends that block would keep every later block of a job without URGENT parking until reset. The preemption chapter rules this out at the front end (UCI-only, part-1 and rejected URGENT jobs send none), and ``pud_cb_decide_chk`` catches only the opposite fault, a LAST_CB with no job announced.
resume hold reached only in the unit bench             The HARQ manager's ``resume_hold`` never rises in the random parking tests (``harq_park``, ``_ooo``, ``_restart`` and ``harq4_park`` at seed 7 fail on ``+expect_hold`` alone), so only the directed ``harq_park_late`` reaches the case. That the front end and scheduler cannot build the order at the top, and that the ring-wait exception never meets a high hold there, rests on review of the front end's record timing and the third park rule (preemption chapter). No top-level test and no proof covers it.
HARQ parking proof                                     ``formal-harq_park`` proves the order and source of streamed lines with free park decisions, resumes, resume records and ``urgent_pending``, to depth 16, with 8-bit blocks only, quiesce held low and a memory that returns address tags. No resumed line reaches ``m_ld`` within 16 steps (the write-back, resume read and stream come first), so the order and source of resumed lines, which write-back a resume read sees, the pins and the park ring are checked only in simulation (``harq_park_*``, ``harq4_park``, ``a_ld_resume`` and the other checkers). ``formal-harq`` and ``formal-harq_quiesce`` keep every block streamed.
pin range with a gap                                   A job's pinned blocks can leave a gap when its first block parks only because another job's block waits (not for an URGENT count), the block is resumed, the next block streams while the resume read is open, and a later URGENT job parks a block after it. A younger write of the streamed block's lines then waits for the later block's resume. This costs time and cannot deadlock (the younger job is without URGENT or gets NO_PREEMPT), and it needs five jobs, which the parking model does not reach.
mutant M77 in the front end                            M77 writes the region entry of the calculator's slot whenever the job has UL-SCH. By review it cannot change an entry that a scan reads (Mutants), so no test can catch it. Two proofs over the whole front end (``make formal-fe_region``, RAM wrappers cut to free outputs, an invariant on the original design that an in-flight entry of the waiting job's slot already holds what its push writes) did not decide within 25 minutes each: PDR reached frame 40, and k-induction passed its base case to depth 40 but found no proof at induction lengths up to 36, because the invariant alone is not inductive. The base case says nothing about the mutant, whose first such write comes 52 cycles after reset. M77 stays in ``dv/mutants/known.tsv``.
parking model size                                     The parking model (``make model-harq``) has one line per code block, one engine, two read IDs, three jobs, two HARQ regions and a park ring of at most one slot, and it takes a resume read as complete when its line leaves for the engine. Quiesce, reset, read errors, the CRC contexts and the TB stream are not in it. It passes with the resume hold only if nothing but the URGENT job's own block records can reach the HARQ manager before its URGENT count (``URGENT_LAG`` 1) and the pbits pass a register (``PBIT_REGISTER``). With ``URGENT_LAG`` 2 a HARQ4 job behind the URGENT job that took a resume ID and waits for a park ring slot still deadlocks (3,341,864 states, by hand). The RTL keeps the lag at 1 because a later job's push comes at least one 16-cycle region scan after the URGENT job's, while ``urgent_pending`` follows within two cycles, but that rests on review, and no test or proof ties the model's constants to the RTL of the front end, the scheduler and the HARQ manager.
Murphi target time                                     Every model run stays under five minutes, but ``make model-harq`` with its ten weakened copies took 432 s on two threads, over the five minutes that the review asked the target to keep.
mutant kills before the runner fix                     Until the mutant runner passed its own interpreter to the copy's make, a mutant whose test could not make its vectors (a ``python3`` without py3gpp) counted as killed. Kill figures of earlier runs on such a machine may therefore be false, and only the runs of this tree's ``make mutants`` count.
re-timed units' port equivalence                       ``make equiv-<unit>`` proved the common FIFO and register slice equal to their RTL before the mends without a bound, but the re-timed units only to 4 to 11 cycles after reset at the small build's widths, each run stopped by its time limit, and the whole UCI rate recovery gave no result (only its fold and flush were compared). That no port event moved rests on the port traces of 17 top-level tests on both builds (``make trace-release TRACE_RELEASE=2a94b68 TRACE_EXACT=1``), which reach what those tests reach.
trace reach                                            The traces carry no CSI part 2 of 1 bit and no 2-bit HARQ-ACK at pi/2-BPSK, the governor's post-check is not run on trace tests, and nothing is written while ``rst_n`` is low, so the ``irq`` level in reset is compared by neither run.
kept register copies                                   Synthesis keeps the copies that split a register's loads (the fold's one-hot positions, the flush's read addresses, the front end's command output groups, the CRC pack stage's advance copies, the ingest's symbol start). They are equal by construction in the RTL and the routed netlists are proved equal to it, but only the HARQ reorder buffer's row copies and the ingest's symbol start have a bound assertion, and the ingest's has not been shown to fire on a planted fault.
absolute build folder                                  The top-level and UCI rate recovery test rules put the working folder in front of ``BUILD_DIR``, so those tests fail with an absolute ``BUILD_DIR``. CI and the README use the relative default. ``make gates`` of both builds in one build folder keeps only the last build's logs.
completion FIFO copy                                   ``pud_regs_fifo`` was written for the completion records before the common FIFO took the same change (its free entry loads in every cycle with room), so it now repeats ``pud_fifo`` for a depth of 16. Folding it back changes the register file's netlist and, through the whole design's mapping, other units' whole-top figures, so it waits for a change that is laid out and synthesized anyway.
=====================================================  ==================================================================================
