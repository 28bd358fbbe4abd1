UL-SCH rate recovery
====================

``pud_ulsch_rr`` takes the UL-SCH LLRs of a job from the UCI demultiplexer,
undoes the bit interleave of 38.212, 5.4.2.2, and accumulates every LLR into
the non-filler circular buffer of its code block (38.212, 5.4.2.1, read
backwards). When a block is complete its buffer is sent to the HARQ manager
as 256-bit lines, one per cycle, while the next block fills the second
buffer.

The LLRs of a job are the concatenation of its C code blocks. Block ``r`` has
E0 LLRs when ``r < C_E0`` and E1 LLRs otherwise, and block boundaries can fall
anywhere inside an input group.

Ports
-----

=====================  =====  ==============================  ===============================================
signal                 dir    width                           meaning
=====================  =====  ==============================  ===============================================
``clk``                in     1                               clock
``rst_n``              in     1                               synchronous active-low reset
``s_job_valid``        in     1                               job record offered
``s_job_ready``        out    1                               job record taken
``s_job_data``         in     ``PUD_LJOB_W``                  job record, fields ``PUD_LJOB_*``
``s_llr_valid``        in     1                               LLR group offered
``s_llr_ready``        out    1                               LLR group taken
``s_llr_data``         in     ``8 LLR_LANES``                 LLR ``k`` of the group in bits ``8k+7:8k``
``s_llr_cnt``          in     ``clog2(LLR_LANES + 1)``        valid LLRs, lanes 0 to ``cnt - 1``
``s_llr_last``         in     1                               the group holds the job's last LLR
``m_cbl_valid``        out    1                               line offered
``m_cbl_ready``        in     1                               line taken
``m_cbl_data``         out    256                             32 circular-buffer values
``m_cbl_touched``      out    1                               the line holds at least one LLR of this job
``m_cbl_last``         out    1                               last line of the code block
``quiesce``            in     1                               quiesce request
``idle``               out    1                               nothing held inside the unit
=====================  =====  ==============================  ===============================================

The parameter ``LLR_LANES`` is 16 in the large build and 8 in the small one.

Job record
----------

The front end sends one record per job that carries UL-SCH, in ring order.

===============  ==========================================================
field            meaning
===============  ==========================================================
``QM``           modulation order Qm: 1, 2, 4, 6 or 8
``C``            code blocks, at least 1
``E0``, ``E1``   rate-matched length of the first ``C_E0`` blocks and of the rest
``C_E0``         number of blocks of length E0, at most C
``EROW0``        ``E0 / Qm``, the symbols of a block of length E0
``EROW1``        ``E1 / Qm``
``K0NF``         non-filler positions of the circular buffer before k0
``NF_LEN``       ``Ncb - F``, the non-filler positions of the circular buffer
``NLINES``       ``ceil(NF_LEN / 32)``
===============  ==========================================================

The unit relies on these properties of the record and does not check them:
E0 and E1 are nonzero multiples of Qm, ``K0NF < NF_LEN``, ``NF_LEN`` is at
least 16, and ``NLINES`` is at most 792. The demultiplexer must deliver
exactly ``C_E0 E0 + (C - C_E0) E1`` LLRs for the job, with ``s_llr_last`` on
the group that carries the last one, and a group never holds LLRs of two
jobs. The bound checker flags a violation of the stream rules.

Position of an LLR
------------------

Inside a block, stream LLR ``f`` (``0 <= f < E``) belongs to modulation symbol
``j = f div Qm`` and row ``i = f mod Qm``. It is e index ``n = i EROW + j`` of
the block, where EROW is ``E / Qm`` of that block, and it lands on non-filler
position

.. code-block:: text

    p = (K0NF + n) mod NF_LEN

Non-filler position ``p`` is circular-buffer position ``p`` when it lies
before the filler bits, and ``p + F`` after them, so the buffer never stores
a filler bit and a run of e indices never jumps.

Accumulation
------------

Every position holds an 8-bit value that starts at 0 for each code block.
Every LLR that lands on a position is added to it, and the sum is clamped to
[-127, 127] after each addition. An input of -128 is taken as -127 before it
is added (the ingest already does this, so it matters only to this unit's
own tests). Positions that no LLR reaches read as 0.

The order of the additions matters only when E exceeds NF_LEN, because then
some positions take more than one LLR. The unit works through a block in
symbol groups of 16 modulation symbols (group ``g`` holds symbols ``16 g`` to
``16 g + 15`` of the block, and the last group can be shorter). Groups are
taken in order, and inside a group the rows ``i = 0`` to ``Qm - 1`` in order.
Row ``i`` of group ``g`` adds its LLRs to the distinct positions
``(K0NF + i EROW + j) mod NF_LEN`` for the symbols ``j`` of the group. A bit-exact
model therefore does this:

.. code-block:: python

    for g in range(ceil(EROW / 16)):
        for i in range(Qm):
            for j in range(16 * g, min(16 * g + 16, EROW)):
                p = (K0NF + i * EROW + j) % NF_LEN
                v[p] = clamp(v[p] + max(llr[j * Qm + i], -127), -127, 127)

For example, with Qm = 2 and E = 40 (EROW = 20) the block adds e indices 0 to
15 (row 0 of group 0), then 20 to 35, then 16 to 19, then 36 to 39.

Output lines
------------

For every code block, in stream order, the unit sends lines 0 to
``NLINES - 1`` in order. Line ``L`` carries values ``32 L`` to ``32 L + 31``,
value ``32 L + k`` in bits ``8k + 7:8k``. The values past NF_LEN in the
last line are -128, a value that the accumulation never produces, and the
HARQ manager writes them as 0 over whatever the region held. ``m_cbl_touched``
is 1 when at least one LLR of this block landed in the line. An untouched
line carries zeros below NF_LEN. ``m_cbl_last`` is set on line ``NLINES - 1``.

Structure
---------

Input groups pass through a register slice, and the intake then writes the
LLRs of a block into a ring of three transposition halves. A half holds one
symbol group, that is ``16 Qm`` LLRs stored in stream order, and a new block
always starts a new half. An input group is rotated into place and written
with lane enables, and it may spill into the next half of the ring. When
fewer than 16 slots of the half remain, the intake waits for the next half to
be free, whether or not the group spills, which keeps the ready path short. A
group that holds the end of one block and the start of the next takes two
cycles. When that group also spills, the short last half of the block goes
into the next half and the new block starts in the one after it.

The drain reads full halves in ring order, one row per cycle. Lane ``j`` of row ``i`` is
LLR ``j Qm + i`` of the half, so each row comes out as a run of up to 16
consecutive e indices and lands on consecutive non-filler positions. In the
first group of a block the row starts are formed one after another from K0NF
by adding ``EROW mod NF_LEN`` (computed once per job by a serial remainder
unit) and wrapping. After every row its pointer, advanced by the group size,
goes to the back of a queue of Qm pointers, so the next row's pointer is
always at the front. A run that crosses position ``NF_LEN`` is split, and the
second part (at position 0) takes one more cycle.

A run of at most 16 positions touches at most two adjacent lines, which lie
in different banks. Each code-block buffer therefore has an even-line and an
odd-line RAM of 396 lines by 256 bits, and a run is a read-modify-write of
one line in each bank. The update takes four stages: run select, rotate and
read, capture, and add and write. A line written in either of the two
previous cycles is forwarded into the capture stage, because the RAM
returns the old word for a read in the cycle of the write. Each line has a
valid bit that is set by its first write and cleared when the line is
sent, and a line whose valid bit is clear is read as zeros. The valid bit is
also the touched flag.

The forwarding matches and the valid-bit lookup are made in the read stage,
against the operations then in the capture and the add stages, and registered,
so the capture stage only selects among the forwarded words, the RAM word and
zero. A valid bit set by the write in the read cycle is missed by that lookup,
but the same write is forwarded, which takes precedence. The write line of
the add stage is also registered as a group one-hot and a member one-hot of
32 lines, and each valid bit is set from the AND of one bit of each, which
keeps the 396-way decode off the line registers that the compares use.

Two code-block buffers alternate. A block claims a free buffer when its first
run is issued, and the buffer is handed to the readout when the block's last
write is done. The readout sends one line per cycle through a four-entry
output queue and frees the buffer after its last line.

Throughput
----------

Filling a half takes Qm input cycles at 16 LLRs per cycle, and draining it
takes Qm cycles. Once a block length puts the input groups out of line with
the halves (E not a multiple of 16), most halves end with a group that
spills into the next half. The next half was drained while the previous one
filled, so the spill finds it free and the intake never waits in steady
state. We need the third half for this. With two halves the spill needed
the half that the drain was still reading, and at Qm = 2 the intake lost one
cycle in every three.

Intake and drain run at the same rate, so every extra drain cycle ends up as
an input stall cycle. The extra cycles per block are:

* one for the group that holds the block boundary,
* one for every split run (at most one per row for each pass through the
  circular buffer),
* ``Qm - ceil(Qm s / 16)`` for a short last group of ``s = EROW mod 16``
  symbols, because its half takes fewer input cycles than drain cycles,
* one per job at the drain to load the job parameters.

Some of these overlap, so the figures below are lower than the sum. A job
that finds the unit idle also stalls its input for 20 cycles at the start
while the job setup (an 18-cycle remainder) runs. Behind another job the
setup overlaps the previous job.

The rate tests run one job of five BG1, Zc = 384, rate 1/3 blocks at full
rate with no output backpressure, and count the stall cycles after the first
block.

====  =====  ==============  ============================  =====================
Qm    E      EROW mod 16     stall cycles per block        limit in the test
====  =====  ==============  ============================  =====================
1     25428  4               0.75                          1
2     25428  10              1.75                          2
4     25428  5               3.25                          4
6     25428  14              0.75                          1
8     25432  11              2.00                          2
====  =====  ==============  ============================  =====================

Against 1589 input cycles per block, the worst of these costs 0.2% of the
input rate. In the small build a half takes ``2 Qm`` input cycles, so the
drain stays ahead and only the boundary group costs a cycle. The readout needs NLINES cycles per block, which is at most half
of the fill time at the code rates the 2.0 Gb/s target uses (792 lines
against 1584 input cycles at BG1, Zc = 384, rate 1/3).

Quiesce and reset
-----------------

Quiesce does not change the data path. The unit completes every job whose
record it has taken once the demultiplexer has delivered the job's LLRs,
which the ingest guarantees by filling an aborted job with erasures.
``idle`` is high when no job record is held, the three transposition halves
and both code-block buffers are free, the update pipeline is empty and no line is
waiting at the output.

While ``rst_n`` is low, ``s_job_ready``, ``s_llr_ready`` and ``m_cbl_valid``
are 0. Reset clears every valid bit, every pointer and every queue, so
the first job after reset starts from empty buffers.

Verification
------------

The testbench (``dv/ulsch_rr``) drives vectors from a Python reference
written from this chapter. Every block whose values stay inside (-127, 127)
is also recovered by py3gpp's LDPC rate recovery (its per-block helper, given
our Ncb, k0 and filler count), the two A = 8048 QPSK jobs go through
py3gpp's ``nrRateRecoverLDPC`` itself, and three code words rate-matched by
``nrRateMatchLDPC`` are recovered by the reference and compared position by
position. The vectors hold 41 jobs:

* BG1, A = 8048 (F = 376), rv 0, QPSK, a run across the filler gap,
* the same block at rv 3 with E above NF_LEN, wrapping through the filler
  region, at 64QAM and at QPSK,
* BG1, Zc = 15 at every rv and Qm 1, 2, 4, 6 and 8, with E up to three times
  NF_LEN,
* three blocks of two lengths at BG1, Zc = 320, sent at 16QAM and then
  retransmitted at 256QAM and pi/2-BPSK,
* BG2, Zc = 52 with Ncb limited to 1800,
* blocks of a few symbols, so that one input group holds several block ends,
* 24 short random jobs of 1 to 4 blocks,
* two full BG1, Zc = 384 blocks at rate 1/3 and 256QAM, last, for timing.

Each run takes the list three times: with random gaps, random group sizes
and backpressure, then again after a reset in mid-traffic with a job record
and LLRs offered in the first cycle after it (and random quiesce pulses), and
then at full rate. Inputs of -128 appear in the saturating jobs.

The rate tests (``make test-ulsch_rr_rate_qm2`` and likewise for Qm = 1, 4,
6 and 8) use their own single-job vectors from the same reference, described
under Throughput, and check every line as well as the stall count. Their
LLRs stay within 40, so every one of their blocks is also compared with
py3gpp.

====================================  ========================================  =====================================
test or run                           command                                   result
====================================  ========================================  =====================================
large build, seed 7                   ``make test-ulsch_rr_large``              pass
small build, seed 7                   ``make test-ulsch_rr_small``              pass
both builds, seeds 1, 2, 3, 11, 29    ``make test-ulsch_rr_large SEED=n``       pass
full-rate job, large build            (last phase)                              3169 input cycles, 1 stall cycle
full-rate job, small build            (last phase)                              6337 input cycles, 1 stall cycle
rate, Qm = 1, 2, 4, 6, 8              ``make test-ulsch_rr_rate_qm2`` etc.      pass, figures under Throughput
top level, QPSK, 2 engines            ``make test-top_throughput``              2.115 Gb/s between first and last TB
unit synthesis, slow corner           ``make synth`` with ``SYNTH_TOP``         met at 2.5 ns, +327 ps before buffering
====================================  ========================================  =====================================

The synthesized unit has 42,372 cells, 8,946 of them registers (the
synthesis step of ``make pnr-ulsch_rr``), besides the 64 register-file macros
of the four line RAMs. The third transposition half accounts for about 1,000
of those registers. A simulation from a random register state (seed 7)
passed when started by hand, but it has no make target yet. ``make coverage``
runs the unit's benches from random register values under Verilator, and
``make pnr-ulsch_rr`` lays the unit out (verification chapter, Layout).
