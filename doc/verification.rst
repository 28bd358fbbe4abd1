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
``model``          the Murphi models of the HARQ ordering (outside CI)
``ber``            fixed-point BLER against the floating-point layered decoder (outside CI)
``pnr``            layout of each unit, equivalence and unit test of the routed netlist (outside CI)
``ci``             lint, elab, formal, mutants, coverage, and test on both builds, side by side, with one closing count
=================  ==========================================================================

``make ci`` starts every check at once and gives each a quarter of the job
budget (``CI_JOBS``, the core count by default), and every check logs to its
own file under ``build/ci/``. Each test counts as a check of its own. The
coverage check compiles its models while the large build's tests run, and
then runs on the vectors that those tests wrote, so a bench whose test failed
fails coverage as well. Coverage needs 90% of the lines and 90% of the
branches of ``rtl/`` and every cover point of the bound checkers.
``dv/coverage/exclusions.tsv`` holds every exclusion with its reason. A new
bench is a row of ``dv/coverage/benches.tsv``: its file lists, top, options
and plus arguments, and the test that writes its vectors.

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
``uci_rr_*``                     every payload class, N from 32 to 1024, E below, at and above N, T mod 16 of 0 and 15, two segments, reset, quiesce, 8 lanes, and the latency of the dense case (S1, R4)
``ulsch_rr_large``, ``_small``   every Qm and rv, limited Ncb, A = 8048 with F = 376, rv 3 through fillers, Zc = 15 (R10), against py3gpp's rate recovery
``harq_*``                       back-to-back jobs on one process (R1), out-of-order returns, error responses, stray beats, reset with and without the memory reset (R8), quiesce, backpressure, throughput, random start
``harq_write_wait``              one-line write bursts that find the write issue empty, so a command waits for its line
``harq_tail``                    blocks that end inside their last line, on regions that hold old values there, combining or not and with the last line touched or not
``engine``, ``engine_random``    14 blocks of both graphs, Zc 2 to 384, early stop on and off, backpressure, from reset and from a random state
``engine_large``                 the largest Zc of every set, heavy backpressure, quiesce
``engine_r2``                    a schedule with same-column writes one and two cycles apart (R2)
``engine_rom``                   the three committed ROM modules equal a fresh generation
``engine_timing``                every row count of both graphs with two iterations, each decision at ``T_DEC + i T_ITER`` cycles from the block's time stamp as the interface chapter's table gives them, and the committed table equal to a fresh run of its generator
``engine_gov``                   governed blocks under the testbench's own TIME, which wraps and jumps ahead, with deadlines far ahead, already past and in between, MIN_ITER equal to ITER_LIMIT, and a backstop stop, checked against the reference, and ``start_eta`` in every cycle against the rule of the engine chapter
``shift``                        every shift for 12 lifting sizes at 384 lanes
``frontend``                     160 random and edge descriptors against a reference and py3gpp's segmentation, every rejection reason
``frontend_rate``                64 short jobs at 400 cycles of read latency, cycles per job (limit 128), rejections and AXI errors among them, quiesce with four reads outstanding
``frontend_random``              the rate run from a random register state of the front end
``regs``                         every register, RW1C, the meeting cases of the interface chapter, ignored writes to read-only, unmapped and unaligned offsets, the ring indices after RING_SIZE and ENABLE writes, FIFO full, quiesce
``cb_sched_e1``, ``_e2``         one and two engines finishing out of order, in-order retirement
``crc_deseg``                    54 jobs with C up to 12, bit errors, reset in a packet, quiesce, against py3gpp's CRCs
``model``                        the model against py3gpp, the model's decoders, the schedule search and the BLER statistics
===============================  ================================================================

Top-level tests
---------------

The top-level testbench (``dv/tb/``) reads the vectors that ``model/pusch.py``
writes, programs the ring through AXI4-Lite, serves descriptors and the HARQ
buffer from an AXI memory model with random latency up to 400 cycles and
out-of-order read returns, drives the LLR stream, and compares every output
stream, every completion record and the final HARQ image with the model bit
for bit. A cycle watchdog ends a hung run as a failure.

===========================  ======================================================================
test                         case
===========================  ======================================================================
``top_smoke``                BG2 Zc = 52 with all three UCI classes
``top_customer``             the requirements' example command
``top_bg1_z2``               smallest BG1 lifting size
``top_bg2_z3``               smallest BG2 lifting size that PUSCH reaches (BG2 cannot segment to Zc = 2)
``top_bg2_z384``             largest BG2 lifting size
``top_rv_sequence``          four combined transmissions with rv 0, 2, 3, 1 (R7)
``top_rv3_filler``           rv 3 wrapping through the filler bits
``top_qm_change``            a retransmission at a different modulation order
``top_same_process``         three jobs on one HARQ process, new then combine (R1)
``top_ack2_hop``             a 2-bit HARQ-ACK puncturing data on a hop boundary
``top_part1``                a part-1 pass
``top_low_snr_bg1``          blocks near the BLER knee, where stale reads show in the decoded bits
``top_low_snr_bg2``          the same at BG2
``top_reset``                reset while HARQ reads are outstanding, with the memory reset too (R8)
``top_quiesce``              quiesce while HARQ reads are outstanding, STATUS.QUIESCED within 200,000 cycles, aborted packets and records, then reset and a bit-exact rerun
``top_quiesce_uci``          the same with UCI-only jobs, quiesced after 20 LLR beats
``top_ack_latency``          polar HARQ-ACK with N = 1024, T = 47 under HARQ reads, limit 64 cycles (R4)
``top_ack_backpressure``     the jobs of ``top_ack_latency`` with CSI part 1, CSI part 2 and TB ready 5% of the time and HARQ-ACK always ready, limit 64 cycles, so backpressure on the other streams never holds back the HARQ-ACK of accepted beats
``top_retx_stall``           retransmission at E = 12672, counting input stall cycles (R5)
``top_throughput``           large build, 9 jobs of two BG1 Zc = 384 blocks, every row, 8 full iterations, measured over the 8 TBs after the first, limit 2.0 Gb/s
``top_random_init``          the whole design from a random register state
``top_random_s1`` to ``s3``  48 jobs each of the model's random mix on seeds 1 to 3, with backpressure and latencies drawn from the seed, every statistics counter checked, and every HARQ-ACK latency held to 64 cycles with that stream always ready
``top_axi_errors``           a new transmission that loses one write burst to DECERR and gets SLVERR on another, its retransmission reading that burst back with a DECERR and an SLVERR read, and a descriptor read that fails on two beats ahead of a clean job
``top_random_err_s1``        the mix of ``top_random_s1`` with AXI error responses drawn on other jobs (``--axi-errors``): SLVERR and DECERR on descriptor beats, HARQ read lines and HARQ write bursts, with the records, IRQ_STATUS, the statistics counters, the HARQ addresses and the final HARQ image checked
``top_random_err_s2``        the same on the mix of ``top_random_s2``
``top_short_jobs``           large build, 40 back-to-back UCI-only and one-PRB UL-SCH jobs behind a descriptor latency of exactly 400 cycles, limit 128 cycles a job at the LLR input (not run on the small build, whose stream stalls mostly inside these jobs, so the figure there does not measure the front end)
``regs_top``                 the register-level view of a job mix, including a rejected descriptor
``regs_top_ulsch``           UL-SCH jobs with a read error and late B responses, so the record waits for the HARQ report (Q4)
``top_ack_latency_bpsk``     polar HARQ-ACK of 151 bits at pi/2-BPSK with one layer (E = 7089), where the demultiplexer runs at half rate, limit 64 cycles, the second job reading HARQ
``top_random_s6``            the random mix of seed 6, where a combining job finds a region last written for a longer block, so the old values past Ncb - F under its last line must be written back as 0
``top_ack2_hop_edge``        a 2-bit HARQ-ACK on reserved REs in the symbols either side of the hop boundary (4 symbols, 2 layers, 16QAM), so it punctures UL-SCH on both sides
``top_ring_wrap``            40 short jobs through a ring of 5 descriptors that software refills after each pop, so the ring wraps 8 times and RING_TAIL moves while fetches are in flight
``top_comp_full``            40 short jobs with the completion FIFO left full for 4,000 cycles: COMP_LEVEL and STAT_JOBS must stay at 16, then every record and output as the model says
``top_quiesce_full``         the jobs of ``top_comp_full``, quiesced while the completion FIFO is full with jobs in flight, and left unpopped for 4,000 cycles: STATUS.QUIESCED must stay clear and COMP_LEVEL at 16, then the records are popped, the quiesce completes, and the rerun after reset matches the model
``top_quiesce_stall``        as ``top_quiesce``, with every output stream stalled for 20,000 cycles after the request: STATUS.QUIESCED must stay clear until the streams resume, and the cut packets then close with ABORT
``top_reset_alone``          24 jobs, quiesce with HARQ reads outstanding while the LLR source pauses, then a reset of the block alone: the memories and the LLR source run on, the rest of the open job and a stray beat on each response channel are offered from the first cycle after it, and the rerun and every counter must match the model
===========================  ======================================================================

Each corner case and test obligation of the requirements maps to these tests.
A case marked as partly covered says what is left.

=================================================  ===============================================================================
obligation                                         tests
=================================================  ===============================================================================
smallest and largest lifting sizes, both graphs    ``top_bg1_z2``, ``top_customer`` and ``top_throughput`` (BG1 Zc = 384), ``top_bg2_z3``, ``top_bg2_z384``. Partly at the top level: BG2 at Zc = 2 cannot come from a PUSCH TB and runs in ``engine`` only
rv 3 wrapping through filler bits                  ``top_rv3_filler`` (A = 8048, F = 376, k0 = 21504 of Ncb = 25344, E = 24336, so the pass wraps and crosses the fillers), ``ulsch_rr_large``
2-bit HARQ-ACK puncturing data on a hop boundary   ``top_ack2_hop`` (the first symbol after each hop's DMRS), ``top_ack2_hop_edge`` (the symbols either side of the boundary), ``uci_demux``
retransmission at a different modulation order     ``top_qm_change`` (QPSK, then 16QAM combining), and the random mixes, which draw Qm for every transmission
reset while HARQ reads are outstanding             ``top_reset`` (memories reset too), ``top_quiesce``, ``top_quiesce_stall`` and ``top_reset_alone`` (quiesce first), ``harq_reset_keep``, ``harq_reset_mem``
reset of the block alone                           ``top_reset_alone`` at the top level, and every unit's own reset case. The block has one reset, so there is no other reset to test alone
reset in mid-traffic                               ``top_reset``, ``top_quiesce``, ``top_quiesce_uci``, ``top_reset_alone``, and the reset cases of ``common``, ``ingest``, ``ulsch_rr_*``, ``crc_deseg``, ``regs`` and ``harq_*``
access in the first cycle after reset              every top-level test (a register read is offered in the first cycle after each reset), ``top_reset_alone`` (also an LLR beat and a stray beat on the descriptor R, HARQ R and HARQ B channels), and the unit benches of ``regs``, ``ingest``, ``ulsch_rr``, ``crc_deseg``, ``cb_sched``, ``harq``, ``uci_rr``, ``frontend`` and ``common``
backpressure                                       every top-level test (random ready on every output and memory channel, LLR gaps, HARQ latency up to 400 cycles with reordered returns), with the rates drawn from the seed in ``top_random_s*``, and ``harq_backpressure`` and ``engine_large``
errors                                             ``top_random_s*`` (rejected descriptors, framing errors, HARQ read errors), ``top_random_err_s*`` and ``top_axi_errors`` (SLVERR and DECERR on descriptor beats, HARQ reads and HARQ writes), ``regs_top``, ``regs_top_ulsch``, ``top_reset_alone`` (strays), ``frontend``, ``ingest``, ``harq_error``, ``harq_stray``
random initial state                               ``top_random_init``, ``ingest_random``, ``uci_demux_random``, ``harq_random_init``, ``engine_random``, ``frontend_random``
assertions on                                      every simulation, unit and top level, binds the checkers of ``dv/checkers/``, and a failed assertion fails the run
=================================================  ===============================================================================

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
   * - ``cb_sched``
     - blocks retire in order within their iteration budget plus 7 cycles, with two abstract engines
     - unbounded (PDR)
   * - ``engine_stop``
     - the engine's stop unit at 2 lanes, for ITER_LIMIT of 1 to 63 and any cap from 1 to ITER_LIMIT, with the read and write streams, MIN_ITER, the backstop time and TIME in every cycle free under the orders below: a block stops only Kb + 8 cycles after the last write of an iteration, always at the decision of iteration cap - 1, at every clean syndrome with ES_SYN, every passing CRC with ES_CRC and every governed decision after MIN_ITER iterations whose TIME is not before the backstop time, with the code of the first rule that holds and the iteration count of that decision, and the CRC has taken all Kb columns of the snapshot by then
     - k-induction, unbounded (depth 4), 46 s of solver time with its failing and cover runs
   * - ``engine_bound``
     - the whole engine at 32 lanes, one block of one line at Zc = 2, with its syndrome, sign flips, CRC result and data memories free, and GOV, MIN_ITER (1 to ITER_LIMIT), DEADLINE, T_ITER and TIME in every cycle free: ``stat_valid`` comes within ITER_LIMIT x (E_rows + 12) + Kb + 54 cycles of the load end and at least ITERS x E_rows + Kb + 9 cycles after it, with ITERS from 1 to the block's cap, and the cap lies between MIN_ITER and ITER_LIMIT (ITER_LIMIT without GOV), for BG1 at 4 rows with one iteration and BG2 at 4 to 6 rows with up to two
     - bounded, 236 steps, every block decided by step 234 (asserted), 5.7 min of process time, and 1.8 min for its failing run, which still fails at step 155 (23 min of wall time on a machine loaded about ten times over)

Each property is also a concurrent assertion in the unit's bound checker and
runs in every simulation.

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
the last of three events:

* its last ``ld`` line, plus the fill lag of the channel buffer,
* the decision (``stat_valid``) of the block before it,
* the last ``dec`` beat of the block two before it, because the block before
  it keeps the engine until the output buffer is free.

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
most the cap, and that CAPPED and GOV agree with the command. It prints the
number of blocks it checked, and every engine test fails when that line is
missing or shows no block. The top-level tests bind it too, but do not yet
require its count.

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

Mutants
-------

``dv/mutants/draw.py`` draws lines with ``shuf`` from a unit's RTL and takes
the first operator of a fixed list that applies. A unit's rows join CI once
its own tests pass. ``dv/mutants/waived.tsv`` holds the equivalent mutants
with their reasons (two at most), and ``dv/mutants/known.tsv`` the survivors
that still need a test or a proof.

The governor added rows M32 to M37 to the engine's share. M32 and M33 are the
two faults that the design review's row L5 names: the backstop fed with the
block's time stamp instead of TIME, and the time stamp taken in the cycle
before the load starts. M34 to M37 were drawn with ``draw.py``'s candidate
filter, ``shuf`` and operator list (random source ``obihiro-governor``), but
only over the engine lines that the governor added or changed, two control
and two data lines. Row M17 follows its line, which now compares with the cap.
M17, M32, M33, M36 and M37 are killed by ``engine`` and ``engine_gov``. M35,
which joins the sign flips after every write instead of at the iteration end,
passes every engine simulation, because a write that flips a sign between a
clean iteration and its decision does not occur in them, and it is killed by
``engine_stop_proof``, the stop unit's proof run as a test. M34 survives and is
listed in ``dv/mutants/known.tsv``.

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
==========================  =======================================================  ==========================================================

Layout
------

``make pnr`` takes each unit alone through synthesis, placement and routing
on the ASAP7 PDK at 400 MHz, from one configuration (``syn/config.mk``) and one
SDC (``syn/constraint.sdc``). ``make pnr-<unit>`` runs a single unit, and its
figures land in ``summary.txt`` in the unit's build folder. Units are laid out
whole, at the large build's default parameters. The slow corner (WC) drives
placement and the clock tree, and both the slow and the fast corner (BC) are
repaired and reported. Every port except the clock has a minimum delay of
20 ps and a maximum delay of 500 ps against the clock. The reset is a data
input like the others, but it is timed only from the clock tree step on,
because placement buffers it first.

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
  HARQ netlist runs ``harq_r1`` and every reset and quiesce case, where the
  testbench takes the read bursts still open at the AXI port in place of the
  reorder buffer's outstanding flag.

Memory macros are placed in rows along the bottom and the top of the core, and
M5 is blocked over the pin edge of each macro so that the router reaches the
pins along M4. After the clock tree we repair hold once more, to 10 ps, in up
to three passes that may each add as many buffers as there are cells, because
the flow's own repair stops at a fifth. Every input has only 20 ps of minimum
delay against a clock tree of up to about 370 ps (``pud_harq``), and the clock
uncertainty of 50 ps also counts for hold, so units with many inputs or short
register-to-register paths need many hold buffers. They more than double the
cell count of ``pud_cb_sched`` and ``pud_harq``.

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
     - 1,707
     - 3,953
     - 0
     - +969.4 / +30.6
     - +1225.0 / +10.1
     - 0
     - proved
     - passed (``cb_sched_e2``)
   * - ``pud_regs``
     - 11,038
     - 18,159
     - 0
     - +899.0 / +79.8
     - +1188.7 / +9.7
     - 0
     - proved
     - passed (``regs``)
   * - ``pud_ingest``
     - 16,161
     - 24,376
     - 0
     - +509.0 / +76.1
     - +997.4 / +8.5
     - 0
     - proved
     - passed (``ingest``)
   * - ``pud_harq``
     - 20,872
     - 41,843
     - 21
     - +358.0 / +29.5
     - +971.6 / +6.5
     - 0
     - proved
     - passed (``harq_r1``, both reset and all three quiesce cases)
   * - ``pud_uci_demux``
     - 53,310
     - 81,062
     - 0
     - +688.1 / +68.7
     - +1081.7 / +7.8
     - 0
     - proved
     - passed (``uci_demux``)
   * - ``pud_crc_deseg``
     - 5,894
     - 9,043
     - 0
     - +909.8 / +72.9
     - +1188.7 / +9.0
     - 0
     - proved
     - passed (``crc_deseg``)
   * - ``pud_frontend``
     - 27,499
     - 41,079
     - 5
     - +497.9 / +20.9
     - +1035.0 / +8.7
     - 0
     - proved
     - passed (``frontend``)
   * - ``pud_uci_rr``
     - 70,702
     - 134,178
     - 192
     - +515.3 / +50.2
     - +1022.2 / +15.2
     - 0
     - proved
     - passed (``uci_rr_mixed``)
   * - ``pud_ulsch_rr``
     - 42,372
     - 77,530
     - 64
     - +625.7 / +94.5
     - +1090.5 / +9.8
     - 0
     - proved
     - passed (``ulsch_rr_large``)
   * - ``pud_ldpc_engine``, 32 lanes
     - 62,200
     - 102,163
     - 49
     - +659.0 / +51.5
     - +1086.5 / +11.0
     - 0
     - proved
     - passed (``tb_engine`` on the ``lanes32`` suite)

Routed cells leave out fill and tap cells, and every run used seed 7. Every
row is a run on the RTL as it is now, and every unit passes. ``pud_uci_rr``
repairs hold to 30 ps, and the engine and ``pud_ulsch_rr`` to 25 ps
(``syn/config.mk``), because routing took up to 12 ps off their placed figures
at 10 ps. ``pud_harq``, the ingest and the demultiplexer end hold repair at
the fast corner with 6.5 to 8.5 ps, short of the 10 ps that the repair aims
at, but not negative.
The engine (``pud_ldpc_engine``, about 517,000 cells at 384 lanes) is laid
out at 32 lanes, as the section below describes, and the top is laid out unit
by unit.

Synthesis
---------

``make synth BUILD=large`` and ``make synth BUILD=small`` synthesize the whole
``pud_top`` at the slow corner of the ASAP7 RVT cells against
``syn/constraint.sdc`` (2.5 ns), with the memory wrapper's arrays placed as
macros. Each run gives two worst setup slacks: that of the netlist as
synthesized, where every net is still unbuffered, and synthesis's own estimate
of the layout, which adds wires, the clock tree and the buffers that
placement will insert. The log lists every endpoint that fails the first, so
each failing path can be traced to its unit.

========  =========  =========  ======  ==========  ===============
build     cells      registers  macros  unbuffered  layout estimate
========  =========  =========  ======  ==========  ===============
large     1,452,292  277,320    1,784   +69 ps      +86 ps
small     873,214    168,665    1,225   +39 ps      +231 ps
========  =========  =========  ======  ==========  ===============

The worst paths before buffering are in the front end in both builds
(``u_calc`` in the large build, ``u_fetch``, a word register to its product
register, in the small one), and the latest by the estimate runs in both from
the engine's edge queue to the inverse shift network. The small build was run
on the tree of the second step below and the large build on the same tree
(the governor's divider and backstop product changed after it, but at the top
synthesis removes both, as the next paragraph says).
The engine's re-read was re-timed in two steps. Before them, the large build
on this tree met the clock by +14 ps by the estimate, on the path from the
write stage's forwarding registers to the stop unit's clean flag. With the
sign flips joined a cycle later in the stop unit, the large build reached
+91 ps before buffering and +86 ps by the estimate, but the small build had
+17 ps by the estimate, on the path from the same forwarding registers to the
APP write data. The second step forms the sum for all three bases and leaves
the forwarding select after the adds (engine chapter, Structure), which gives
the figures of the table. At the top the front end still drives GOV as 0, so synthesis
removes the governor's cap and backstop logic there, and the governor's own
timing comes from the engine synthesized alone, where GOV is an input.

A run takes about 10 minutes and 9 GB (large) on four threads. A change in
one unit can move paths in others by tens of ps, because the whole design is
mapped anew, and a path that passes with room in its unit alone can fail at
the top, where its loads and neighbours differ. Every path that failed at the
top was therefore cut in the RTL until it was clearly short, never by
relaxing the clock. The paths that failed on earlier trees, and their fixes, were:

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
=====================================================  ==================================================================

Neither build runs in CI.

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

Both targets pass at seed 7 on both builds of the release tree, on the
netlists of the synthesis table above.

========  =========================================  ===============================================
build     ``gates-top_smoke``                        ``gates-top_reset``
========  =========================================  ===============================================
large     1,367 cycles, the same count as the RTL    15 cycles in reset, 4,405 after
small     1,673 cycles                               15 cycles in reset, 4,405 after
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
The engine's hold is repaired to a 25 ps margin instead of the 10 ps of the
other units (``syn/config.mk``), because routing took 12 ps off the placed
figure of a check-row register-file address in an earlier run. The netlist
test runs ``tb_engine`` with ``PUD_NETLIST`` defined, which leaves out the
read slot count and the forwarding counts that read the engine's registers by
name, on the ``lanes32`` vectors of ``dv/engine/gen_vectors.py``: twelve
blocks of both graphs at lifting sizes from 2 to 32, some with a row subset,
with early stop by syndrome and by CRC, against the model bit for bit. One
output buffer of the routed netlist, changed to an inverter in a copy, fails
it with 37 beat errors. The run at seed 7 gave these figures.

===============================  ==========================
synthesized cells                62,200
routed standard cells            102,163 (no fill or tap)
macros                           49 ``fakeregfile_128x64``
WC setup / hold                  +659.0 ps / +51.5 ps
BC setup / hold                  +1086.5 ps / +11.0 ps
unrouted nets, router DRC        0, 0
equivalence                      proved
netlist test                     passed, 12 blocks
layout time                      5.9 min on four threads
===============================  ==========================

These are the figures of release 1.0. The engine with the governor was laid
out by the same target on the tree before the last change of the governor's
backstop product. Synthesis gave 67,206 cells and met 2.5 ns with 193 ps by
its estimate, the latest path running in the channel buffer. The layout
routed 112,598 standard cells (no fill or tap) and 49 macros with no router
DRC violation, and the flow's final report gave a worst setup slack of
+289.7 ps and a worst hold slack of +7.6 ps over both corners. The setup
figure is lower than the release's because the engine alone takes
``time_now`` as a port with 500 ps of input delay, and the path from it
through the backstop compare to the flush of the streams is now the longest.
The equivalence check of that netlist ended inconclusive (exit 2, no
relation between the registers found), so the netlist test and the
per-corner report did not run, and the engine's closure with the governor is
not shown. Synthesis had taken 85 register bits of the governor as constants
(top bits that never change, such as bit 15 of the accepted command's cost),
some of them in registers without a reset, which a check that lets the
RTL's registers power up freely cannot match. Giving those registers their
exact widths or a reset should let the check close, but that has not been
run.

Known issues
------------

Each line is a target that is missed or a weakness found by a probe or by
review. No test fails today, so ``KNOWN_ISSUE_TESTS`` is empty, and
``dv/mutants/known.tsv`` holds one survivor (M34).

=====================================================  ==================================================================================
item                                                   reason
=====================================================  ==================================================================================
fixed-point loss at BG2 Zc = 52 (``make ber``)         Met with little margin: 0.176 dB (95% interval 0.161 to 0.191) at seed 1, 0.184 dB (0.165 to 0.199) at seed 2 and 0.178 dB (0.159 to 0.192) at seed 3, against 0.2 dB. The interval is a paired bootstrap and leaves out the bias of interpolating between grid points 0.1 dB apart. Stale reads at 18 rows cost most of the loss, because columns 0, 1 and 11 are read by nearly every layer. Joint schedules with 34 stale reads per iteration instead of 48, one weighted on those columns, and a 9-cycle loop in the model bought no BLER, so the schedule is unchanged.
whole-top timing margin                                The engine paths are fixed: ``make synth`` of the whole top meets 2.5 ns with +86 ps (large) and +231 ps (small) by synthesis's layout estimate. Before buffering the large build meets it with +69 ps, but the small build only with +39 ps, on a front end path (``u_fetch``, a word register to its product register) that no engine change touches, so the 50 ps margin is met in the large build only. Runs of the top on trees that differed only in one unit moved other paths by up to 70 ps, and the top has not been laid out whole.
UCI rate recovery macro use                            Each instance places 192 register-file macros (64 ``fakeregfile_64x64`` using 8 of 64 bits, 128 ``fakeregfile_32x46`` using 17 of 46), 576 for the three, so most of their bits are unused. Fewer, wider memories would need the banks' independent addresses folded into the word.
hold buffers                                           Inputs have a 20 ps minimum delay and hold carries 50 ps of uncertainty, against clock trees of up to 370 ps, so hold repair more than doubles the cell count of ``pud_cb_sched`` and ``pud_harq``. ``pud_uci_rr``, the engine and ``pud_ulsch_rr`` repair hold to 30 ps, 25 ps and 25 ps instead of 10 ps, because routing took up to 12 ps off the placed figure.
engine layout with the governor                        ``make pnr-engine_lanes`` routed the engine with the governor with positive setup and hold slack, but its equivalence check ended inconclusive, so equivalence and the netlist test are not shown for it (Engine layout at reduced lanes). The governor's constant register bits are the suspected cause.
engine netlist width                                   The engine is laid out and run as a netlist only at 32 lanes (``make pnr-engine_lanes``), so its netlist test covers lifting sizes up to 32. Larger sizes run in RTL only, and the whole top runs as a netlist only in ``make gates``.
engine stop bound proof                                The stop unit's decisions, with the cap and the backstop, are proved for every iteration limit (``engine_stop``), but the whole engine's bound only for small blocks at 32 lanes: BG1 at 4 rows with one iteration and BG2 at 4 to 6 rows with up to two (``engine_bound``, 236 steps). Larger blocks need a depth beyond CI's time and are checked by ``pud_engine_stop_chk`` in every simulation. The proofs hold the cap between MIN_ITER and ITER_LIMIT, but no proof shows that the cap equals the interface chapter's formula or that the backstop time is computed right: no harness for the governor's arithmetic has been written. ``engine_gov`` checks both against the reference in simulation, and ``pud_engine_gov_chk`` checks the cap's range in every simulation.
quiesce output checks                                  While a quiesce runs, the top-level testbench compares only the closing beat of packets that end normally, and it takes any record with ABORT for a job in flight without checking it against that job's own TB status beat. The fault fixed in the CRC and desegmentation unit's idle was found by ``pud_regs_chk``, not by these checks.
output backpressure and the LLR input                  That a stalled output stream eventually stalls the LLR input follows from the demultiplexer's credits and the 16 job slots, and is stated in the interface chapter, but no test asserts it. The HARQ-ACK stream's independence of the other streams is tested (``top_ack_backpressure``).
descriptor error on the first beat                     The interface chapter leaves TAG and PART1 undefined when the descriptor's first beat has an error response, so the model refuses that case and the random mixes inject errors on beats 1 to 63 only.
HARQ region after a failed write                       A failed HARQ write is not retried and software must restart the process, as the interface chapter says. The testbench's memory writes SLVERR bursts and drops DECERR ones, which is one memory's behaviour, not a check of the block.
front end job pace                                     At best one job per 64 cycles, the length of a descriptor burst, so jobs with fewer LLR beats still leave the input idle between jobs. On the small build the short-job run takes 154.8 cycles a job, mostly stalls inside the jobs, and ``top_short_jobs`` runs on the large build only.
reset without quiesce                                  After a reset of the block alone, a late R beat is taken as data once its ID is reused, so the interconnect must be reset with the block, as the interface chapter requires.
BG2 at Zc = 2                                          A PUSCH TB cannot segment to Zc = 2 at BG2, so that size is tested at unit level only.
mutant M34 survives                                    The backstop time recomputed in every step but step 4 survives ``engine_gov``. It is wrong only in the first steps of a load, long before the first decision, so we believe it equivalent, but it is not proved, and the two waivers are taken.
governor engine count                                  The engine forms ``ceil((C - r) / ENGINES)`` for one or two engines only. A build with a third engine needs that step extended.
py3gpp limits                                          ``nrLDPCEncode`` picks the wrong set index for BG2 at small K, and py3gpp's polar functions lack puncturing, shortening and the triangular interleaver, so those paths are checked only against the model.
=====================================================  ==================================================================================
