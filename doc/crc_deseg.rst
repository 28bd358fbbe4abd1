CRC and desegmentation
======================

``pud_crc_deseg`` takes the decoded code blocks of each job in retirement
order, checks the code-block CRCs, joins the blocks back into the transport
block, checks the transport-block CRC and sends the TB packet with its status
beat. It takes one 64-bit beat per cycle. For a job with CBS it also sends one
status word per code block, and for a governed job it reports whether the
status beat left after the job's deadline. When the blocks of an URGENT job
arrive between those of a job without URGENT, the unit suspends the earlier
job in a second context and sends the two packets interleaved on their own
TIDs.

Ports
-----

======================  =====  ======================  =================================================
signal                  dir    width                   meaning
======================  =====  ======================  =================================================
``clk``                 in     1                       clock
``rst_n``               in     1                       synchronous active-low reset
``s_dec_valid``         in     1                       decoded beat offered
``s_dec_ready``         out    1                       decoded beat taken
``s_dec_data``          in     64                      decoded bits, bit ``64b + i`` of the block in bit ``i`` of beat ``b``
``s_dec_last``          in     1                       last beat of the code block
``s_dec_hdr``           in     ``PUD_DHDR_W``          block header, fields ``PUD_DHDR_*``, stable over the block
``s_dec_tid``           in     1                       1 when the block's job is URGENT, stable over the block
``m_axis_tb_tvalid``    out    1                       TB stream
``m_axis_tb_tready``    in     1
``m_axis_tb_tdata``     out    64
``m_axis_tb_tkeep``     out    8
``m_axis_tb_tuser``     out    ``PUD_TB_USER_W``       ``{ABORT, STATUS, TAG}``
``m_axis_tb_tlast``     out    1
``m_axis_tb_tid``       out    1                       TID of the packet, ``s_dec_tid`` of its job
``tb_done_valid``       out    1                       one-cycle event when a status beat is taken
``tb_done_slot``        out    ``PUD_SLOT_W``          job slot of that packet
``tb_done_status``      out    ``PUD_TBST_W``          status word of that packet
``tb_done_gov``         out    ``PUD_TBGOV_W``         governor summary of that packet, ``PUD_TBGOV_*``
``time_now``            in     32                      TIME as the register file shows it in this cycle
``quiesce``             in     1                       quiesce request
``idle``                out    1                       no packet open and nothing held
======================  =====  ======================  =================================================

Input blocks
------------

A code block arrives as ``ceil(K' / 64)`` beats with ``s_dec_last`` on the
final one, where K' comes from the header. The bits past K' in the last beat
are ignored. Blocks arrive in order ``CB = 0`` to ``C - 1`` for each job. The
jobs of each TID arrive in ring order, and without URGENT jobs the blocks of
one job are never split. The next section covers the split case. The header fields used are SLOT, CB, C, KP (K'),
CRC_SEL, A, TAG, ITERS and STOP, and for the governor CAP, T, DURATION,
CAPPED, GOV, CBS and DEADLINE. GOV, CBS and DEADLINE are the same in every
block of a job, and the unit takes them from block 0. CRC_SEL names the transport-block CRC
(``PUD_CRC_24A`` or ``PUD_CRC_16``). It is CRC24A when A > 3824 and CRC16
otherwise (38.212, 7.2.1), and the unit takes it from the header as given.

Contexts and TIDs
-----------------

Blocks arrive in retire order, and with preemption that is not ring order. A
job without URGENT (TID 0) may have its first blocks decoded, then the
blocks of one or more URGENT jobs (TID 1), then the rest of its blocks. The
unit therefore keeps two job contexts: the job being output, held in the
pack and word stages, and at most one suspended job, held in
``pud_crc_deseg_ctx``. A context holds everything the unit carries from one
block of a job to the next.

=========================  ==================================================================
context field              held in
=========================  ==================================================================
partial TB word            the packing accumulator and its fill level
TB word count              the index of the next TB word, which places the ``tkeep`` and the
                           masking of the last data beat
running TB CRC             the word stage
block statistics           FAILED_CBS, MAX_ITERS, EARLY_STOPS, ITER_SUM and DL_STOPS so far
governor summary           CAPPED and MIN_CAP so far, GOV and DEADLINE
job fields                 SLOT, TAG, C, A, CRC_SEL, CBS and the TID
block status words         one RAM bank per context, indexed by CB
=========================  ==================================================================

The unit routes each block by the SLOT of its header, which is unique among
the jobs in flight.

* Block 0 of a job starts a new context. If the current job is still open,
  it is first moved to the suspended context (suspend).
* Any other block belongs to the current job or to the suspended one. A
  block of the suspended job swaps the two contexts (restore), whether or not
  the current job has finished.
* A block that belongs to neither, which only happens to the tail of a job
  that quiesce has aborted, is dropped.

For example, with job L of 16 blocks and an URGENT job U of two blocks, the
retire order L0 to L3, U0, U1, L4 to L15 gives one suspend at U0 and one
restore at L4. The TB stream then carries L's data words from blocks 0 to 3,
U's whole packet on TID 1, and the rest of L's packet on TID 0. Each
TID's packets are whole and in ring order, and the packets of the two TIDs
may interleave at any block boundary.

The scheduler sends a resumed block to an engine whenever no streaming
command waits at the head of ecmd, which can happen between two blocks of an URGENT job, so the order
L0 to L3, U0, L4, U1, L5 to L15 is also possible. L4 then restores L while U
is still open, U1 restores U while L is open, and both contexts stay open
through those swaps. Only one job per TID can be open, so a third context is
never needed. A job start while one job is open and another is suspended
breaks that rule. The unit then closes the current packet with ABORT, so the
stream stays well formed, and a checker assertion fails.

A block that does not follow the job of the block before it, or block 0 of
a job while another is open, costs one or two cycles at the pack stage: a
cycle to sort the block by its SLOT and a cycle to swap. A swap also puts a
marker word into the word register, and the word stage swaps the TB CRC
when it takes the marker, so the CRC is exchanged at the same point of the
word stream. In a run without URGENT no block ever needs sorting or a swap,
so such a run keeps the release 1.0 timing cycle for cycle.

The block status words of the two open jobs go to different banks of the
block word RAM (512 words). A job started while another is suspended takes
the other bank, and otherwise bank 0. Each bank has its own flag for words
still to be read, and a job start waits only for the flag of its own bank.

CRCs
----

All CRCs follow 38.212, 5.1. The first bit of a sequence is the coefficient of
the highest power, the parity bits follow the data with ``p_0`` first, and
there is no initial value or final inversion. A sequence with its parity
passes when the division of the whole sequence by the generator leaves no
remainder. The unit computes that remainder with a shift register cleared to
zero, 64 bits per cycle, and a last partial word is padded with zeros at its
end. Padding at the end multiplies the remainder by a power of D, which
never makes a nonzero remainder zero, so the check is exact.

=========  ==========================================================================================
CRC        generator
=========  ==========================================================================================
CRC24A     D^24 + D^23 + D^18 + D^17 + D^14 + D^11 + D^10 + D^7 + D^6 + D^5 + D^4 + D^3 + D + 1
CRC24B     D^24 + D^23 + D^6 + D^5 + D + 1
CRC16      D^16 + D^12 + D^5 + 1
=========  ==========================================================================================

Desegmentation
--------------

When C > 1, every block is K' - 24 data bits followed by its CRC24B. The unit
checks the CRC24B over all K' bits of the block and drops its 24 parity bits.
The data bits of blocks 0 to C - 1, joined in order, form the sequence b of
38.212, 5.2.2, that is the A TB bits followed by the L bits of the TB CRC, and
``C (K' - 24) = A + L``. When C = 1 the block itself is that sequence, with
``K' = A + L``. The TB CRC is checked over all ``A + L`` bits.

TB packet
---------

Every job that reaches the unit gets exactly one packet. The data beats carry
the A TB bits, packed with TB bit ``8n + q`` in bit ``7 - q`` of byte ``n``,
and byte ``n`` in ``tdata[8 (n mod 8) + 7 : 8 (n mod 8)]`` of beat ``n div 8``.
So the first TB bit is the MSB of byte 0. There are ``ceil(A / 64)`` data
beats. ``tkeep`` is all ones except on the last data beat, where it marks the
``ceil(A / 8) - 8 (ceil(A / 64) - 1)`` valid bytes from byte lane 0. Every bit
past A in the last data beat is 0, including the lanes that ``tkeep`` clears.
The TB CRC bits are never sent.

A status beat follows the data beats. It has ``tuser`` STATUS set, ``tlast``
set, ``tkeep`` all ones and the status word in ``tdata``. Every beat of the
packet carries the job TAG in ``tuser``. ABORT in ``tuser`` is set only on the
status beat of an aborted packet. The packet is sent whether or not the
CRCs passed.

=====  ================  ======================================================================
bits   field             value
=====  ================  ======================================================================
0      ``CRC_OK``        1 when the TB CRC passed
1      ``ABORT``         1 when the packet was closed by quiesce
15:8   ``FAILED_CBS``    C > 1: blocks whose CRC24B failed. C = 1: 1 when the TB CRC failed
23:16  ``C``             C from the header
29:24  ``MAX_ITERS``     largest ITERS of the job's blocks
39:32  ``EARLY_STOPS``   blocks whose STOP is syndrome or CRC, saturating at 255
55:40  ``ITER_SUM``      sum of ITERS over the blocks, saturating at 65535
63:56  ``DL_STOPS``      blocks whose STOP is deadline, saturating at 255
=====  ================  ======================================================================

The other bits are 0. When the status beat is taken, ``tb_done_valid`` pulses
for one cycle with the job's SLOT, the same status word and the governor
summary below. Between pulses ``tb_done_slot``, ``tb_done_status`` and
``tb_done_gov`` hold the last report, and after reset they are 0. A deadline stop is not an early stop, so a governed block
counts in at most one of EARLY_STOPS and DL_STOPS.

For example, A = 100 with CRC16 gives C = 1 and K' = 116. The block is two
beats, and the packet has two data beats (13 bytes, ``tkeep`` 0x1F on the
second) and the status beat.

Block status words
------------------

A job whose blocks have CBS set gets C more beats between its last data beat
and its status beat, one per code block in block order. They have every
``tkeep`` bit set, ``tuser`` STATUS and ``tlast`` clear and the job TAG in
``tuser``, and carry this word.

=====  ================  ======================================================================
bits   field             value
=====  ================  ======================================================================
0      ``CRC_OK``        C > 1: the block's CRC24B passed. C = 1: the TB CRC passed
2:1    ``STOP``          STOP from the header
8:3    ``ITERS``         ITERS from the header
14:9   ``CAP``           CAP from the header
31:16  ``DURATION``      DURATION from the header
63:32  ``t``             T from the header
=====  ================  ======================================================================

Bit 15 is 0. With A = 100 and CBS, the packet above becomes two data beats,
one block word and the status beat.

Governor summary
----------------

``tb_done_gov`` comes with ``tb_done_valid`` and holds three fields.

===========  =========  =============================================================================
field        bits       value
===========  =========  =============================================================================
``CAPPED``   7:0        blocks whose header has CAPPED set
``MIN_CAP``  13:8       smallest CAP among the blocks of a governed job, 0 when GOV is clear
``LATE``     14         GOV is set and TIME in the cycle of the status beat's transfer is after DEADLINE
===========  =========  =============================================================================

TIME is after DEADLINE when ``time_now - DEADLINE``, taken modulo 2^32 as a
signed number, is above 0, so a transfer exactly at DEADLINE is on time. For
example, with DEADLINE = 0xFFFFFFFF a transfer at TIME 0 is late (the
difference is 1), and with DEADLINE = 0 a transfer at 0xFFFFFFFF is on time.
LATE is decided at the output of the unit's queue, in the cycle in which
``m_axis_tb_tready`` takes the status beat, so a stream partner that holds
the status beat past the deadline makes the job late. A job with neither GOV
nor CBS gets exactly the release 1.0 packet, at the same cycles, and a
summary of 0.

Quiesce
-------

While ``quiesce`` is high, a packet that is open (its job has started and its
last beat has not yet been packed) is closed at once. A suspended job is
then swapped in and closed the same way, so each TID with an open packet
gets its abort status beat. The 64-bit words
already formed are still sent, and the bits left in the packing accumulator
are dropped. Then comes a status beat with ABORT set in ``tuser`` and in the
status word and ``CRC_OK`` 0. In that word, MAX_ITERS, EARLY_STOPS and
ITER_SUM count every block of which a beat was packed, FAILED_CBS counts the
CRC24B failures of the blocks packed whole (0 when C = 1), and C comes from
the header. A job whose first beat reaches the pack stage (one cycle after it
is taken) while ``quiesce`` is high gets a packet that is only such a status
beat, with all counts 0. The remaining beats of an aborted job are taken and
dropped up to the last beat of its block ``C - 1``, even if ``quiesce`` falls
before then. Dropping also ends at the first beat of block 0 of any job,
because the scheduler throws away the blocks of an aborted job that were not
yet given to an engine, so block ``C - 1`` may never come. That beat is
handled as the start of a new job. A block of a job aborted while suspended
(a resumed block that an engine had already taken) belongs to no context
and is dropped as well. A packet whose job has already delivered
all of its blocks finishes normally, with its block words if it has CBS.

An aborted packet carries no block words, even for a job with CBS, because
its blocks may never all arrive. Its governor summary counts CAPPED and
MIN_CAP over the blocks of which a beat was packed (MIN_CAP is 0 when there
are none), and LATE is judged as for any status beat.

``idle`` is high when no packet is open or suspended, no beat or word is held in the
pipeline, the output queue is empty and no ``tb_done_valid`` is pending.
The report trails the closing beat by one cycle, and ``idle`` stays low
through that cycle, because a quiesce forces the records of every job as
soon as all units are idle and the report would otherwise meet the forced
record of its own job. Dropping the tail of an aborted job does not hold
``idle`` low, because nothing of it is kept.

While ``rst_n`` is low, ``s_dec_ready``, ``m_axis_tb_tvalid`` and
``tb_done_valid`` are 0. Reset closes nothing and clears both contexts. A packet that was open or
suspended is lost, and the first beat after reset must be the first beat of
a job (``CB = 0``).

Structure
---------

A beat goes through three stages.

=============  ================================================================================
stage          work
=============  ================================================================================
input          counts the beat's position in its block, clears the bits past K' and notes how
               many of its bits belong to the TB sequence (the first K' - 24 when C > 1)
pack           runs the CRC24B over the beat and shifts its TB bits into a 128-bit accumulator
               at the current fill level, giving a 64-bit TB word whenever 64 bits are collected
word           runs the TB CRC over each word, masks and bit-reverses the words that hold A
               bits and writes them into a four-entry output queue
=============  ================================================================================

The input and pack stages and the word register are in
``pud_crc_deseg_pack``, which also masks and bit-reverses the word register's
contents for the data beat. ``pud_crc_deseg`` holds the word stage, the output
queue and the completion report, and ``pud_crc_deseg_ctx`` the suspended
context, its TB CRC and the block word RAM. A swap exchanges the pack
stage's context registers with the saved vector in one cycle, through a
two-way select on each register.

After a job's last beat, the pack stage spends one cycle on the partial last
word, and the word stage writes the status beat one cycle after that word,
so a job costs about two cycles beyond its beats. Each stage holds only when
the stage after it is full, so a stall on ``m_axis_tb_tready`` reaches
``s_dec_ready`` through the queue. Each CRC advances 64 bits in one cycle
through an XOR tree per state bit, whose taps are formed at elaboration.

The fill level steers every bit of the shift and of the accumulator, so it is
held in eight kept copies, one for each 8-bit slice of the accumulator, each
with its own add. A checker assertion holds the copies equal to the level
that the control uses. The level is always below 64, so the low six bits of
the level plus the beat's TB bit count are the next level whether or not a
word leaves, and bit 6 of that sum is the word-out flag. The word register
between the pack and word stages loads on every advance of the pack stage,
and its contents are read only while it is valid, which keeps the word-out
flag off the enable of its 64 data bits.

The pack stage advances when its word register is empty or the word stage
takes the word, and the take follows the output queue's ready, which comes
late in the cycle. Every register of the stage therefore has its next value
formed from registers alone (the statistics adds included), and the advance
selects it as the last step. The advance is formed eight times, each from its
own kept copy of the word register's valid, one for each group of registers
(the stage state, the accumulator, the word data, the word index, the word
header, the word statistics, the job fields and the two deadline fields), so
that the late take never drives one large tree.

A block's status word is written to its context's bank of the block word RAM
at its CB index when its last beat is packed, with the block's CRC24B result. After the word stage has
taken the job's last word, it reads the words back one a cycle and places
them in the output queue ahead of the status beat, taking CRC_OK of a single
block from the TB CRC. The first beat of the next job in the same bank waits at
the pack stage until the last word has been read, because that job writes
the same entries. The wait only follows a job with CBS, so a run of jobs without
CBS keeps the release 1.0 timing. The governor fields of the status beat
(GOV, DEADLINE, MIN_CAP, CAPPED) travel with it through the output queue.
At the status beat's transfer, TIME and DEADLINE are registered next to
``tb_done_gov``, and the subtraction for LATE runs from those registers to
the register file, so it is kept off the queue's read mux. The small build's
synthesis had put a ripple subtraction behind that mux, 122 ps short of
2.5 ns before buffering.

The job start and job end flags (first beat of block 0, last beat of block
C - 1) and a flag that the block has the SLOT of the beat before it are
decoded from the offered header as the input register loads, not from its
outputs. The job start flag decides whether a beat is packed,
dropped or aborted, and that decision drives the enables of the fill level
copies and the accumulator, so it must come straight from a flop.

Verification
------------

The testbench (``dv/crc_deseg``) drives vectors from a Python reference
written from this chapter and the interface chapter, whose CRCs are checked
against py3gpp's ``nrCRCEncode``. The vectors hold 83 jobs: sizes at the
CRC16 and CRC24A boundary (A = 3824 and 3825), single and multiple blocks in
both graphs up to C = 12, and random sizes, with bit errors in data or parity
bits of some blocks and junk past K' in every last beat. 29 of the jobs have
GOV, CBS or both, with every stop reason, random CAP, CAPPED, ``t`` and
DURATION, and deadlines at 0, 1, 2, 2^31 - 1, 2^31, 2^32 - 2 and 2^32 - 1 or
at random. The reference gives every packet beat, block words included, and
each job's CAPPED and MIN_CAP.

A second part of the vectors, from a generator of its own so that the first
part stays as it was, covers preemption. About 15 jobs without URGENT (TID
0, mostly many blocks, every other one with CBS or GOV) each come with one
to three URGENT jobs (TID 1) of one block of a single beat (A = 24), one
small block, or several blocks, with CBS and GOV at random. The blocks of
the two TIDs are merged at random in a retire order that keeps each TID's
jobs in ring order and each job's blocks in order. Mostly a whole URGENT job
falls between two blocks of the other job, but it may also fall before the
other job's block 0, and a block of the other job may fall between two
URGENT blocks. A last pair of jobs always alternates its blocks (three
blocks without URGENT, two URGENT ones), so the two open contexts are
swapped in every run. Slots are given in rotation as jobs start, never the
slot of the other open job. Each governed job without URGENT has its
smallest CAP in block 0 and that block capped, so a summary that loses the
blocks before a split is seen. Seed 7 gives 48 such jobs, 30 of them URGENT.

The testbench checks each TID's packets on their own, beat by beat with
``tid``, ``tuser`` and ``tkeep``, in ring order, and every report against the
status beat that it follows. Each run goes through these phases:

#. random gaps and backpressure,
#. a reset in mid-packet followed by traffic in the first cycle after it,
#. a reset while an URGENT packet and a packet without URGENT are both open
   at the output, followed by traffic in the first cycle after it,
#. a reset under quiesce with a job taken in the first cycle after it,
#. quiesce windows that abort packets (checked as a prefix of the expected
   packet and an abort status beat). Among the preemption blocks, half the
   windows wait until both TIDs have a packet open,
#. full rate.

The run fails unless the TIDs interleave and at least one quiesce window
closes the packets of both TIDs. The bound checker adds that a job never
starts while one job is open and another is suspended, that every block
packed follows its job's last block (after a restore too), that the two
open jobs use different banks, and that each TID's packet keeps one TAG,
with cover points for a suspend, a restore, a swap of two open jobs and a
suspended job closed by quiesce.

The testbench keeps its own TIME, which starts at 0xFFFF0000 and so wraps
early in the run, and judges LATE from it at the transfer of each status
beat. When a governed status beat reaches the head of the stream, the
testbench holds it for 1 to 3 cycles and at random moves TIME (as a software
write would) so that the transfer lands 1 cycle before, at or 1 cycle after
the deadline, 2^31 - 2 to 2^31 cycles after it, or on the other side of the
wrap from a deadline near it. The run fails unless each of these cases and
both outcomes occur. The testbench also checks that the completion outputs
hold between reports and are 0 after reset.

With ``+trace=FILE`` the testbench lists every transfer at the ports and
every report. A run of the 54 jobs without GOV or CBS (the first 54 of seed
7, all four phases) gave the same list, 125,128 lines, cycle for cycle and
bit for bit, with this design and with the release 1.0 design taken from
version control. The testbench from before the second context, which has no
URGENT jobs and leaves ``s_dec_tid`` open, gave the same list with the design
before and after the second context for all 83 jobs of seeds 7 and 3 (every
phase, 208,857 and 176,572 lines). These comparisons have no make target.

=====================================  ==============================================  ===============================================================
test or run                            command                                         result
=====================================  ==============================================  ===============================================================
all phases, seed 7                     ``make test-crc_deseg``                         pass, 15,832 beats sent while the other TID had a packet open
seeds 1, 2, 3, 5, 11, 29               ``make test-crc_deseg SEED=n``                  pass
full rate, seed 7                      (last phase of ``make test-crc_deseg``)         31496 beats in 32003 cycles
=====================================  ==============================================  ===============================================================

Synthesis and layout figures of the unit are in the verification chapter.
