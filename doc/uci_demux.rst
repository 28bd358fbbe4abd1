UCI demultiplexer
=================

``pud_uci_demux`` splits each job's LLRs into the HARQ-ACK, CSI part 1,
CSI part 2 and UL-SCH streams by the per-symbol plan of 38.212, 6.2.7. It
has two halves that meet only at the lane queue. The classifier
(``pud_uci_class``) reads the plan records from the ingest's planner and,
running ahead of the data, produces a class for every lane of every planned
beat. Its beat former is ``pud_uci_beat``, each rule is a ``pud_uci_pick``,
and ``pud_uci_lanes`` maps the REs back onto lanes, flags the final group of
each class and holds the lane queue. The layout of the group payload that passes between them
is in ``pud_uci_group.vh``. The data path (``pud_uci_route``) pairs
each beat from the ingest with its lane classes, packs the lanes of each
class from lane 0 and writes one group per class into that class's output
queue.

.. code-block:: text

    plan, djob --> [beat former] --> [reserved] --> [HARQ-ACK] --> [CSI1] --> [CSI2] --> [lane map] --> lane queue
                                                                                                           |
    beat link --> beat queue ------------------------------------------------------------------------> [pack] --> ACK, CSI1, CSI2, UL-SCH queues

Every class decision is made with counters and small constant tables. No
division is used.

Ports
-----

=========================  =====  ==========================================================
port                       dir    meaning
=========================  =====  ==========================================================
``clk``, ``rst_n``         in     clock, synchronous active-low reset
``s_plan_*``               in     plan records from the ingest, valid/ready
``s_djob_*``               in     job records from the ingest, valid/ready
``s_beat_*``               in     descrambled beats from the ingest, valid only
``credit_take``            in     the ingest committed a beat
``credit_ok``              out    every class queue has room for one more beat, and the pacing allows it
``m_ack_*``                out    HARQ-ACK groups: valid, ready, data, scr, cnt, last
``m_csi1_*``               out    CSI part 1 groups, same signals
``m_csi2_*``               out    CSI part 2 groups, same signals
``m_ulsch_*``              out    UL-SCH groups: valid, ready, data, cnt, last
``quiesce``                in     quiesce level (the unit behaves the same either way)
``idle``                   out    nothing queued or in flight
=========================  =====  ==========================================================

The parameters are ``LLR_LANES`` (16 or 8), ``CLASS_DEPTH`` (8, groups per
class queue and beats in the beat queue), ``SYM_DEPTH`` (16, plan records),
``LANE_DEPTH`` (16, lane entries) and ``BEAT_LEAD`` (1, beats the ingest may
commit ahead of their lane classes). The widths of the plan fields and
totals default to those of ``pud_defs.vh`` and are parameters only so that
the proof can shrink them.

Routing rules
-------------

The data REs of a symbol are numbered 0 to NRE - 1 in stream order, and RE
``r`` carries LLRs ``P r`` to ``P r + P - 1`` of the symbol, with
``P = LLR_PER_RE = NL x Qm``. Write ``S[j]`` for the ``j``-th element (from 0)
of an ordered set ``S``. The classes of a symbol are found in this order:

1. Reserved set ``R``. With ACK_SMALL set, ``R`` holds REs ``j RSV_D`` for
   ``j < RSV_CNT``. With ACK_SMALL clear, ``R`` is empty whatever RSV_CNT
   holds.
2. HARQ-ACK set ``A``. With ACK_SMALL set, ``A`` holds ``R[j ACK_D]`` for
   ``j < ACK_CNT``. With it clear, ``A`` holds REs ``j ACK_D`` for
   ``j < ACK_CNT``.
3. CSI part 1. ``B1`` is the ordered set of REs in neither ``R`` nor ``A``.
   CSI part 1 takes ``B1[j CSI1_D]`` for ``j < CSI1_CNT``.
4. CSI part 2. ``B2`` is the ordered set of REs that are not CSI part 1 and,
   with ACK_SMALL clear, not in ``A``. Reserved REs stay in ``B2``. CSI part
   2 takes ``B2[j CSI2_D]`` for ``j < CSI2_CNT``.
5. UL-SCH takes the rest of ``B2``.

With ACK_SMALL set, an RE of ``A`` also belongs to the CSI part 2 or UL-SCH
class under rules 4 and 5. The HARQ-ACK class receives its P real LLRs, and
the other class receives P zero LLRs (erasures) in the same stream position.
With PART1 set, the CSI part 2 and UL-SCH LLRs are dropped, erasures
included. With ULSCH clear, the UL-SCH LLRs are dropped.

The hardware walks each set in order and takes a hit every D-th element
until CNT hits are taken. A hit position beyond the set is simply never
reached, and the class then comes up short. The front end rejects such
plans, so this happens only with a faulty plan. Counts of 0 give no hits,
and D is used only when CNT is above 1.

For example, take a symbol of 120 REs with ACK_SMALL set, RSV_CNT = 40,
RSV_D = 3, ACK_CNT = 20, ACK_D = 2, CSI1_CNT = 0 and CSI2_CNT = 0. ``R`` is
REs 0, 3, 6 and so on up to 117. HARQ-ACK takes every second of them, REs 0,
6, 12 up to 114. Every RE goes to UL-SCH, and the 20 HARQ-ACK REs reach it as
erasures.

Output groups
-------------

The data path works on the planned beats of the ingest. A symbol of NLLR
LLRs has ``ceil(NLLR / LLR_LANES)`` beats, full except the last, and erasure
beats follow the same layout. For every beat and every class, the lanes of
the beat that go to that class form one group, in lane order, packed from
lane 0. A beat with no lane for a class makes no group for it. So the
concatenation of a class's groups is exactly the class's LLRs of the job in
stream order, and the group boundaries follow the input beats.

=========  =================================================================
field      meaning
=========  =================================================================
``data``   lane ``k`` in bits ``8k+7:8k``, the descrambled LLR or 0 for an erasure
``scr``    ``c(i)`` of the LLR's stream position, erasures included (not on UL-SCH)
``cnt``    valid lanes, 1 to ``LLR_LANES``, lanes at and above it are 0
``last``   the group holds the job's final LLR of the class
=========  =================================================================

``last`` is found by counting each class down from its total in the job
record (G_ACK, G_CSI1, G_CSI2 and G_ULSCH of the ingest). A class whose total
is 0 makes no group. With PART1 set, there are no CSI part 2 or UL-SCH groups
at all.

For example, with ``LLR_LANES = 16`` and ``P = 6`` (64QAM, one layer), a
symbol's first beat holds REs 0 and 1 whole and the first four LLRs of RE 2.
If RE 0 is HARQ-ACK and REs 1 and 2 are UL-SCH, the beat makes an ACK group
with ``cnt = 6`` and a UL-SCH group with ``cnt = 10``. The next beat starts
with the last two LLRs of RE 2, which go to UL-SCH again.

Flow control and rates
----------------------

The demultiplexer keeps a credit counter per class queue, loaded with
``CLASS_DEPTH``. Each ``credit_take`` reserves one group in every class
queue. A class gets its credit back when the group leaves its queue, or when
the beat is packed and makes no group for that class. ``credit_ok`` is high
while every counter is above 0. The beat queue has ``CLASS_DEPTH`` entries,
which is as many beats as the credits allow, so it never overflows. Once
accepted, a beat reaches the HARQ-ACK queue whatever the state of the other
class streams.

The classifier handles ``LLR_LANES / 2`` new REs per cycle. For ``P`` of 2
and more no beat holds more than that, so the data path runs at one beat per
cycle. For ``P = 1`` a beat holds ``LLR_LANES`` REs and takes two classifier
cycles, so the input runs at half rate. A beat from the ingest reaches the
HARQ-ACK output 3 cycles after it appears on the beat link when its lane
classes are ready, which they are whenever the classifier is ahead.

The credits alone would let the ingest fill the beat queue while the
classifier is behind, and at ``P = 1`` every beat would then wait about 16
cycles for its lane classes. A second counter paces the ingest instead. It
starts at ``BEAT_LEAD``, counts up for every lane entry the classifier puts
into the lane queue and down for every ``credit_take``, and ``credit_ok``
is low while it is 0. A beat is therefore committed at most ``BEAT_LEAD``
beats ahead of its lane classes, and at half rate its lane entry is ready
when the beat reaches the head of the beat queue. The HARQ-ACK group of a
beat then enters the class stream 5 cycles after the beat's LLR transfer at
every ``P``. The counter never exceeds ``LANE_DEPTH + BEAT_LEAD``, because
the classifier keeps at most ``LANE_DEPTH`` entries that no committed beat
has taken, and it holds no beat back while the classifier is ahead.

Each rule takes two classifier stages. The first works out, for every gap
below ``LLR_LANES / 2``, which candidates that gap would pick, how many, and
the gap after the group. It needs only the candidate ranks, the member count
and the step, and it meets small constant tables in an AND-OR. The second
stage selects one row by the current gap and steps the gap and the count,
so the loop that carries a rule from one group to the next is a row select
and a 12-bit subtract. Each rule takes its candidates from a register that
the stage before has already masked. A beat reaches the lane queue 11 cycles
after the beat former takes it, and the lane queue has 16 entries, so the
classifier keeps one beat per cycle with room to run ahead.

Results
-------

Slow-corner synthesis of ``pud_uci_demux`` alone in the large build, at the
2.5 ns clock (``make synth SYNTH_TOP=pud_uci_demux
SYNTH_F=rtl/ingest/ingest.f``), with the beat pacing:

=======================================  ============
figure                                   value
=======================================  ============
cells                                    53,310
registers                                13,184
setup slack by synthesis's estimate      +450 ps
setup slack of the unbuffered netlist    +277 ps
=======================================  ============

The queues hold most of the registers: four class queues of 8 groups, the
beat queue, the plan queue and the lane queue. The latest path is the beat
former's symbol count into the first group register. The whole unit also
met a 1.9 ns clock in a trial synthesis.

Conservation
------------

Every input LLR goes to exactly one class, or is dropped by the PART1 or
ULSCH rules. Erasures are extra zero LLRs and come only from HARQ-ACK REs of
a small payload, P per such RE.

``formal/uci_demux/conserve.sby`` proves this with SymbiYosys in two
bounded tasks at ``LLR_LANES = 4``, of 26 cycles (class, with 8 lane
entries) and 18 cycles (route). The last lane entry of the largest job the
class task allows leaves in cycle 19. Together they cover the
whole unit, because the classifier and the data path meet only at the lane
queue.

=========  ==================================================================================
task       what is proved
=========  ==================================================================================
class      ``pud_uci_class`` on one job of one or two symbols with 1 to 4 REs, counts and
           spacings of 0 to 3 (invalid plans included), P of 1 to 3, every flag and free
           backpressure. Every lane entry follows the planned beat layout (count, symbol and
           job marks), lanes past the count have no class, every lane has at most one real
           class and exactly one when PART1 is clear and ULSCH is set, an erasure rides only
           on a HARQ-ACK lane of a small payload, PART1 leaves no CSI part 2 or UL-SCH lane,
           ULSCH clear leaves no UL-SCH lane, and no entry follows the last planned beat.
route      ``pud_uci_route`` (beat queue, pairing, packing, class queues and credits) at
           ``CLASS_DEPTH = 2`` on three beats whose lane classes obey the rules above and
           arrive independently of the beats, with free backpressure. One LLR, chosen
           freely, carries a marked value. It leaves at most once per class, never in a
           class its route does not name and never as a real value where it is an
           erasure, and once everything has been sent and the unit is idle it has left in
           exactly the classes its route names. Lanes past ``cnt`` are 0.
=========  ==================================================================================

``make formal-uci_demux`` runs both tasks and passes only when both pass.

The bound checker ``pud_uci_demux_chk``, bound to ``pud_uci_route``, states
the same rules as concurrent assertions in simulation: no lane has two real
destinations, erasures ride only on HARQ-ACK lanes, every class group holds
exactly the values of its lanes in lane order with 0 for erasures, and
whenever the unit is idle the input lanes equal the output LLRs minus the
erasures plus the dropped lanes. It also asserts that the beat and class
queues never overflow and that every beat and its lane classes agree on the
count and the symbol and job marks. ``pud_uci_pace_chk``, bound to
``pud_uci_demux``, asserts that no beat is committed without pacing
allowance and that the allowance stays within ``LANE_DEPTH + BEAT_LEAD``.

Verification
------------

``make test-uci_demux`` and ``make test-uci_demux_small`` run the shared
testbench of ``dv/ingest`` on plans from ``dv/uci_demux/gen_uci_demux.py``,
and ``make test-uci_demux_random`` runs the first of them from a random
register state of the unit. The plans cover random plans with every class at
every Qm and NL, small HARQ-ACK payloads on reserved REs, the 120-RE example
above with and without CSI, a 2-bit HARQ-ACK on the first symbol of the
second hop puncturing UL-SCH, UCI-only jobs, a part-1 pass followed by the
full job on the same LLRs, a pi/2-BPSK job at half rate and one-beat
symbols. Every class group is compared with the reference in
``dv/ingest/ingest_ref.py``, which builds the sets of the routing rules
directly rather than with counters.
