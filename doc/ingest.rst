Ingest and descrambler
======================

``pud_ingest`` takes the LLR stream, matches it against the job plan,
descrambles it and hands it to the UCI demultiplexer one beat at a time. It
has three parts. The planner reads the front end's job and symbol records
ahead of the stream, works out where every symbol starts in the scrambling
sequence and forwards the plan to the demultiplexer. A jump-ahead pipeline
turns each symbol's start offset into the Gold sequence state for that
offset. The streamer checks the framing of the LLR beats, runs the Gold
generator at ``LLR_LANES`` bits per beat and sends descrambled beats on.

.. code-block:: text

    ijob, srec --> [planner] --offset, c_init--> [jump-ahead, 21 stages] --> state queue --+
                      |  \--symbol queue, job queue--------------------------------------+
                      |                                                                  v
                      +--plan, djob--> pud_uci_demux        s_axis_llr --> [streamer + Gold generator]
                                                                             |  two register stages
                                                                             v
                                                                   beat link --> pud_uci_demux

Because the planner normally runs a whole job ahead of the stream, every
symbol start finds its Gold state waiting, so a symbol can start on any cycle,
even when every symbol is one beat long.

Ports
-----

=========================  =====  ==========================================================
port                       dir    meaning
=========================  =====  ==========================================================
``clk``, ``rst_n``         in     clock, synchronous active-low reset
``s_ijob_*``               in     ``PUD_IJOB`` records, valid/ready
``s_srec_*``               in     ``PUD_SREC`` records, valid/ready
``s_axis_llr_*``           in     the LLR stream (``tvalid``, ``tready``, ``tdata``, ``tkeep``, ``tuser``, ``tlast``)
``m_plan_*``               out    one plan record per symbol to the demultiplexer, valid/ready
``m_djob_*``               out    one job record per non-drained job to the demultiplexer, valid/ready
``m_beat_*``               out    descrambled beats, valid only (credit flow)
``credit_take``            out    a beat for the demultiplexer was committed this cycle
``credit_ok``              in     the demultiplexer can take one more beat
``err_valid``              out    one-cycle error event of a job
``err_slot``               out    the job's slot
``err_flags``              out    ``PUD_ERR_*`` flags (FRAME, ABORT)
``close_valid``            out    one-cycle close of a job that is not drained
``close_slot``             out    the job's slot
``stat_drop``              out    one-cycle pulse per beat dropped outside a job
``quiesce``                in     quiesce level from the register unit
``idle``                   out    nothing open, queued or in flight
=========================  =====  ==========================================================

The parameters are ``LLR_LANES`` (16 or 8) and ``SYM_DEPTH`` (16, entries of
the symbol and state queues).

Planner
-------

The planner takes one record per cycle. For a job without DRAIN it pops the
``ijob`` record and then the job's symbol records up to the one with LAST set.
For every symbol it issues the symbol's start offset to the jump-ahead
pipeline, pushes NLLR and LAST into the symbol queue and pushes a plan record
to the demultiplexer. After the last symbol it spends two cycles on the class
totals below, first the products by the low and high three bits of
``LLR_PER_RE`` and then their sum, so no multiply sits in front of a queue
write. It then pushes a job record into its own job queue and one to the
demultiplexer. A DRAIN job has no symbol records, and its job record goes
only into the job queue. A job therefore takes NSYM + 4 planner cycles.

Symbol records reach the planner through a register slice (``u_srec_slice``).
The front end drives them from the read mux of its record FIFO, and without
the slice that mux, with a select of 128 loads, sat in front of the planner's
21-bit offset add in the whole top. The slice keeps one record per cycle and
adds one cycle before a job's first symbol.

The planner steps to the next symbol only while the symbol queue and the
demultiplexer's plan queue both have room. Both readies come straight from
registers, which follow their queue's level one cycle ahead and equal the
queue's own ready in every cycle (the checker asserts this), because that
step enables the offset and sum registers and both queue writes.
The symbol queue's flag is chosen from three compares of the level (hold,
after a push, after a pop) by that cycle's push and pop, so the streamer's
pop, which is decided late, only selects.

The demultiplexer's job record carries the class totals in LLRs. With
``P = LLR_PER_RE`` and sums over the job's symbols:

==========  ==========================================================================
total       value
==========  ==========================================================================
G_ACK       ``P x sum(ACK_CNT)``
G_CSI1      ``P x sum(CSI1_CNT)``
G_CSI2      ``P x sum(CSI2_CNT)``, 0 for a part-1 pass
G_ULSCH     ``P x sum(NRE - CSI1_CNT - CSI2_CNT - A)``, where A is ACK_CNT when
            ACK_SMALL is clear and 0 when it is set, and 0 for a part-1 pass or when
            ULSCH is clear
==========  ==========================================================================

The plan must satisfy ``NLLR = NRE x LLR_PER_RE`` and ``NLLR >= 1`` in every
symbol. The front end guarantees both, since it rejects a job with NRE = 0 in
any symbol below NSYM, and the bound checker asserts them.

Scrambling sequence
-------------------

The Gold sequence is the one of 38.211, 5.2.1, with ``x1`` started at
``x1(0) = 1`` and zeros elsewhere, and ``x2`` started from
``c_init = n_RNTI x 2^15 + n_ID`` (field ``CINIT`` of the ``ijob`` record),
so ``c(n) = x1(n + 1600) xor x2(n + 1600)``. LLR ``i`` of a job is the
``i``-th LLR of the job in stream order, counting every planned LLR of every
symbol from 0, erasures included. It takes ``c(i)``. Symbol ``s`` therefore
starts at sequence index ``1600 + NLLR_0 + ... + NLLR_(s-1)``.

The jump-ahead pipeline computes the 31-bit states of ``x1`` and ``x2`` at
that index. Stage ``b`` multiplies both states by the constant matrix that
advances the register by ``2^b`` steps when bit ``b`` of the index is set.
We form the matrices at elaboration from ``t^(2^b + r) mod p(t)``, with
``p(t) = t^31 + t^3 + 1`` for ``x1`` and ``p(t) = t^31 + t^3 + t^2 + t + 1``
for ``x2``. Indices up to ``2^21 - 1`` are covered, which holds 14 symbols of
the largest NLLR. Within a symbol the generator steps ``LLR_LANES`` positions
per beat, and lane ``k`` of a beat takes bit ``k`` of ``x1 xor x2``.

The streamer keeps the flag "at a symbol start" (no LLRs left of the symbol
before) in a register of its own, next to the remaining count, and a kept
copy of it selects the Gold state. Both states are stepped ahead of that
select, the queued state of the next symbol and the running state, so the
select is the last step before the state registers.

Descrambling
------------

Lane ``k`` of beat data holds LLR ``tdata[8k+7:8k]`` as a two's complement
value ``v``. The ingest first reads -128 as -127, then outputs ``-v`` when
``c(i)`` is 1 and ``v`` when it is 0. With BYPASS set the value is only
clamped. The scrambling bit ``c(i)`` goes with every LLR on the beat link,
whether BYPASS is set or not.

For example, with BYPASS clear, an input of -128 at a position with
``c(i) = 1`` leaves as +127, and an input of 5 at a position with
``c(i) = 0`` leaves as 5.

Framing
-------

A job's beats follow its plan. Symbol ``s`` takes ``ceil(NLLR_s / LLR_LANES)``
beats, each full except the last, which holds the remaining LLRs in lanes 0
up. The streamer compares every accepted beat of an open job with this
layout.

A job opens only on a beat with ``tuser[1]`` set. Such a beat waits with
``tready`` low until the head of the job queue holds the job's record, and
for a job without DRAIN also until the Gold state of the job's last symbol
has left the jump-ahead pipeline and ``credit_ok`` is set. The beat is then
the job's first beat. Because every state of the job is ready when it
opens, no symbol start inside the job waits.

================================================  =================================================================
case                                              outcome
================================================  =================================================================
beat without ``tuser[1]`` while no job is open    accepted, dropped, ``stat_drop`` pulse
``tuser[0]`` differs from "first beat of symbol"  FRAME, the beat is used as planned
``tkeep`` differs from the planned lanes          FRAME, the beat is used as planned
``tlast`` before the job's last planned beat      FRAME, the beat is used, the rest of the job is erasures
job's last planned beat without ``tlast``         FRAME, the job ends with that beat
beat with ``tuser[1]`` while a job is open        FRAME, not accepted, the rest of the job is erasures, then the beat opens the next job
DRAIN job                                         the marked beat and later ones are dropped up to and including ``tlast``, or up to the next ``tuser[1]``
================================================  =================================================================

Erasures are zero LLRs. They are generated on the planned beat layout at up
to one beat per cycle and carry the scrambling bits of their positions, so
the demultiplexer and every unit behind it always see exactly the planned
number of LLRs. While erasures are generated, beats without ``tuser[1]`` are
accepted, dropped and counted, and a beat with ``tuser[1]`` waits. Beats
dropped by a DRAIN job are not counted in ``stat_drop``.

Every job that is not drained closes once, in the cycle after its last beat,
or last erasure beat, has been issued, with ``close_valid`` and its slot. A
job with a framing error reports its error event with FRAME set in the same
cycle and on the same slot. The register file waits for the close before it
writes the job's record, because for a job without payload (A = 0 and no
UCI) nothing else tells it that the beats have arrived and whether their
framing was good. DRAIN jobs report nothing.

Note that only a marked beat opens a job. Leftover beats after a reset or
after an early ``tlast`` are therefore dropped and never shift later jobs.

Beat link
---------

The beat link is a push interface. ``credit_take`` is pulsed in the cycle a
beat is committed (an accepted beat of an open job or a generated erasure
beat), and the beat appears on ``m_beat_*`` two cycles later. The first of
the two register stages loads in every cycle and is read only while its
valid is set, which keeps the commit decision off its enables. The streamer
commits a beat only while ``credit_ok`` is high. ``credit_ok`` comes from the
demultiplexer's credit counters and its beat pacing, so once a beat is
committed it never waits for a stalled class stream or for its lane classes.

=========================  ===============================================================
signal                     meaning
=========================  ===============================================================
``m_beat_valid``           a beat is present
``m_beat_data``            ``LLR_LANES`` descrambled LLRs, lane ``k`` in bits ``8k+7:8k``
``m_beat_scr``             ``c(i)`` of each lane
``m_beat_cnt``             planned LLRs in the beat, 1 to ``LLR_LANES``, in lanes 0 up
``m_beat_sym_first``       first beat of a symbol
``m_beat_job_first``       first beat of a job
``m_beat_job_last``        last beat of a job
=========================  ===============================================================

Lanes at and above ``m_beat_cnt`` are 0 in both ``m_beat_data`` and
``m_beat_scr``.

Quiesce and reset
-----------------

While ``quiesce`` is high the streamer accepts every beat and drops it,
counting it in ``stat_drop``. An open job stops taking beats and finishes with
erasures. A DRAIN job closes at once. Jobs still queued in the ingest are run
as erasure-only jobs, so every unit behind the ingest sees each job's planned
length. Each job cut short this way closes and reports an error event with
ABORT set (and FRAME if it also had a framing error). ``idle`` is high when no job is
open, the planner, queues and pipelines are empty and no record is waiting
on ``s_ijob`` or ``s_srec``.

``tready`` is gated with ``rst_n``, so no beat is accepted during reset.
Reset clears every control register. The first beat after reset is treated
like any beat while no job is open.

Rate and latency
----------------

The streamer commits one beat per cycle while credits last, including at
every symbol start. The demultiplexer limits a job with ``LLR_PER_RE = 1`` to
one beat every two cycles through its beat pacing, which holds the input
rather than letting beats queue behind the classifier. A beat committed in
cycle ``t`` is on the beat link in cycle ``t + 2``.

A job can open only 21 cycles after the planner has taken its last symbol
record. With a queue of ``SYM_DEPTH`` = 16 entries, a job of short symbols
that follows a job with many symbols may therefore start a few cycles late.

Results
-------

Slow-corner synthesis of ``pud_ingest`` alone in the large build, at the
2.5 ns clock (``make synth SYNTH_TOP=pud_ingest SYNTH_F=rtl/ingest/ingest.f``,
and the synthesis step of ``make pnr-ingest`` for the registers and the
estimate):

=======================================  ============
figure                                   value
=======================================  ============
cells                                    16,190
registers                                3,844
setup slack of the unbuffered netlist    +356 ps
setup slack by synthesis's estimate      +402 ps
=======================================  ============

The jump-ahead pipeline holds about half of the registers. By the estimate
the latest path runs from the job's LLR_PER_RE to the planner's class
totals.

Verification
------------

The testbench ``dv/ingest/tb_ingest.sv`` runs the ingest and the
demultiplexer together on vectors from ``dv/ingest/gen_ingest.py``, whose
reference (``dv/ingest/ingest_ref.py``) follows this chapter and takes the
scrambling sequence from py3gpp's ``nrPRBS``. It compares every beat on the
beat link, every class group, every error event, every close (with an error
event never coming without the close of its slot) and the dropped-beat
count.
Class streams see random backpressure with long UL-SCH stalls, the records
and the stream random gaps, and the stream keeps its beat valid through
reset.

=======================  ===========================================================================
test                     content
=======================  ===========================================================================
``ingest``               every Qm, one-beat symbols, missing ``tlast`` before two jobs of equal
                         length, early ``tlast`` with the rest of the job still sent, a job-start
                         mark inside a job, bad ``tuser[0]`` and ``tkeep``, DRAIN jobs closed by
                         ``tlast`` and by a mark, BYPASS, -128 inputs, reset in the middle of a job,
                         and leftover beats in the first cycle after reset
``ingest_small``         the same at ``LLR_LANES`` = 8
``ingest_rate``          16 back-to-back jobs of 14 symbols, half of them one beat long, no
                         backpressure. The test fails on any cycle where an open job is offered a
                         beat and does not take it.
``ingest_rate_small``    the same at ``LLR_LANES`` = 8
``ingest_random``        ``ingest`` from a random register state of ``pud_ingest``
=======================  ===========================================================================

``make test-ingest`` (and the other names) runs one test from the repository
root. The bound checker ``pud_ingest_chk`` asserts that ``tready`` is low in
reset, that a beat is committed only with credit and reaches the link two
cycles later, that lanes past the count are zero, that no -128 leaves the
unit and that the state queue never overflows. ``pud_room_chk`` asserts that
the registered readies of the symbol queue and the plan queue equal the
queues' own.
