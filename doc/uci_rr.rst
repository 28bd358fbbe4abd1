UCI rate recovery
=================

``pud_uci_rr`` turns the LLR stream of one UCI class (HARQ-ACK, CSI part 1
or CSI part 2) back into soft values of the code word before rate matching.
The top level has one instance per class. Payloads of 1 to 11 bits are folded
as they arrive into a small bank of wide accumulators. Polar payloads pass
through a triangle staging buffer that undoes the interleave of coded bits,
and the resulting row runs are accumulated into a segment buffer at
sub-block deinterleaved addresses, so the readout produces the code word in
natural order at 32 values per cycle.

Every value is the exact sum of the LLRs that fold onto it, and it is
saturated once, to [-127, 127], when it leaves the unit. The result therefore
does not depend on the order in which LLRs are added.

Ports
-----

=====================  =====  ==============================  ====================================================
signal                 dir    width                           meaning
=====================  =====  ==============================  ====================================================
``clk``                in     1                               clock
``rst_n``              in     1                               synchronous active-low reset
``s_job_valid``        in     1                               job record offered
``s_job_ready``        out    1                               job record taken
``s_job_data``         in     ``PUD_UJOB_W``                  job record, fields ``PUD_UJOB_*``
``s_llr_valid``        in     1                               LLR group offered
``s_llr_ready``        out    1                               LLR group taken
``s_llr_data``         in     ``8 LLR_LANES``                 LLR ``k`` of the group in bits ``8k+7:8k``
``s_llr_scr``          in     ``LLR_LANES``                   scrambling bit of LLR ``k`` in bit ``k``
``s_llr_cnt``          in     ``clog2(LLR_LANES + 1)``        valid LLRs, lanes 0 to ``cnt - 1``, 1 to LLR_LANES
``s_llr_last``         in     1                               the group holds the job's last LLR of this class
``m_axis_tvalid``      out    1                               output beat offered
``m_axis_tready``      in     1                               output beat taken
``m_axis_tdata``       out    ``8 UCI_LANES``                 value ``32 b + k`` of the packet in bits ``8k+7:8k`` of beat ``b``
``m_axis_tkeep``       out    ``UCI_LANES``                   valid lanes, all set except on a packet's last beat
``m_axis_tuser``       out    ``PUD_UCI_USER_W``              {abort, segment index, TAG}
``m_axis_tlast``       out    1                               last beat of a packet
``done_valid``         out    1                               one-cycle pulse, the job is finished in this class
``done_slot``          out    ``PUD_SLOT_W``                  slot of the finished job
``done_abort``         out    1                               with ``done_valid``: the quiesce cut or dropped the job's packet
``quiesce``            in     1                               quiesce request
``idle``               out    1                               no job or packet held inside the unit
=====================  =====  ==============================  ====================================================

``LLR_LANES`` is 16 in the large build and 8 in the small one. ``UCI_LANES``
must be 32, because one segment buffer address holds 32 values.

Job record
----------

The front end sends one record per accepted job, in ring order.

============  =================================================================
field         meaning
============  =================================================================
``SLOT``      job slot, returned on ``done_slot``
``TAG``       job tag, returned in ``tuser``
``MODE``      ``PUD_UCI_NONE``, ``PUD_UCI_SMALL``, ``PUD_UCI_RM`` or ``PUD_UCI_POLAR``
``OBITS``     payload bits O (1 or 2 for SMALL)
``ETOTAL``    LLRs of the class in the job
``TWO_SEG``   polar payload with two segments
``NLOG2``     log2 of the polar mother code length N, 5 to 10
``ESEG``      rate-matched length E of one polar segment, at most 8192
``RM_TYPE``   ``PUD_RM_REPEAT``, ``PUD_RM_PUNCTURE`` or ``PUD_RM_SHORTEN``
``TRI_T``     side T of the coded-bit interleaver triangle, smallest T with T (T + 1) / 2 >= E
``QM``        modulation order, 1, 2, 4, 6 or 8
``DROP``      the class is dropped in this job (CSI part 2 of a part-1 pass)
============  =================================================================

The unit uses the fields as given and checks none of them. The front end
must send RM_TYPE ``PUD_RM_REPEAT`` exactly when E >= N.

Class stream
------------

A job of mode SMALL, RM or POLAR (with DROP clear) takes exactly the groups of
its class stream up to and including the group with ``last`` set. The stream
must carry ETOTAL LLRs for it, at least ``ESEG`` for one segment and ``2
ESEG`` for two. A job of mode NONE, or with DROP set, takes no group at all,
so the demultiplexer must send nothing for it. Groups of the next job may
follow the last group at once.

Soft values are in [-127, 127] and positive for bit 0. The LLRs on the stream
are already descrambled. The scrambling bits are used only by the 1-bit
payload.

Small payloads
--------------

For 1 and 2 bits the encoded sequence c of 38.212, 5.3.3.1 and 5.3.3.2 is
repeated by rate matching (38.212, 5.4.3), so LLR ``n`` of the job carries
position ``n mod Q`` of c, with Q = Qm for 1 bit and Q = 3 Qm for 2 bits. The
unit keeps one accumulator per output value and adds each LLR to the value
its position names.

=======  ===========================================================  ===============
bits     position ``p`` of c (0 to Q - 1)                               output values
=======  ===========================================================  ===============
1        ``p = 0`` is c0, ``p = 1`` is the placeholder y, others x      c0
2        ``p mod Qm = 0`` is c0, c2, c1 for ``p div Qm`` = 0, 1, 2      c0, c1, c2
2        ``p mod Qm = 1`` is c1, c0, c2 for ``p div Qm`` = 0, 1, 2      (same)
2        other positions are x                                          (same)
=======  ===========================================================  ===============

For Qm = 1 and 2 bits the sequence is c0, c1, c2. For example, with 2 bits
and Qm = 4 the 12 positions are c0, c1, x, x, c2, c0, x, x, c1, c2, x, x.

An x position contributes nothing. A y position is added to c0 with the sign
``(-1)^(s_prev XOR s_y)``, where ``s_y`` is the scrambling bit of the y LLR
and ``s_prev`` that of the LLR just before it (the c0 LLR of the same
modulation symbol). The reason is that 38.211, 6.3.1.1 sends y as a copy of
the scrambled bit before it, so after descrambling with its own bit the y LLR
stands for ``c0 XOR s_prev XOR s_y``.

For 3 to 11 bits (mode RM) LLR ``n`` is added to value ``n mod 32`` of the
Reed-Muller code word, and the packet has 32 values.

The accumulators are 29 bits wide, which holds the exact sum of 2^21 LLRs.
The packet holds ``sat(acc)`` where ``sat(x) = min(127, max(-127, x))``.

Polar payloads
--------------

With two segments, segment ``r`` (0 or 1) takes LLRs ``r ESEG`` to ``(r + 1)
ESEG - 1`` of the job. Every LLR past the last segment is discarded.

Inside a segment the unit undoes 38.212, 5.4.1 with ``I_BIL = 1``, in three
steps.

Triangle
~~~~~~~~

The transmitter writes e row by row into a triangle whose row ``i`` (0 to T -
1) has ``T - i`` columns and reads it column by column, skipping the positions
past E. Row ``i`` starts at ``S_i = i T - i (i - 1) / 2`` in e. The unit
counts the received LLRs down the columns of the same triangle, so LLR ``f``
of the segment lands on row ``i`` and column ``j``, which is ``e_k`` with ``k =
S_i + j``. Column ``j`` holds ``L_j`` LLRs, and with ``Z = T (T + 1) / 2 - E``
the lengths are

- ``m`` the largest integer with ``m (m + 1) / 2 <= Z`` (m is at most 15),
- ``iE = T - 1 - m``, the last row that holds any LLR,
- ``cE = m - (Z - m (m + 1) / 2)``, the last column of row ``iE``,
- ``L_j = min(T - j, iE) + (1 if j <= cE else 0)``.

For example E = 20 gives T = 6 and Z = 1, so m = 1, iE = 4, cE = 1, and the
column lengths are 5, 5, 4, 3, 2, 1 (row 5, a single position, is empty).

Bit selection
~~~~~~~~~~~~~

N is ``2^NLOG2`` and E the segment length. ``e_k`` stands for ``y_n`` with

==============  ==================  ================================================
RM_TYPE         n                    positions that receive no LLR
==============  ==================  ================================================
repetition      ``k mod N``          none (E >= N)
puncturing      ``k + N - E``        ``y_0`` to ``y_{N-E-1}``, which read as 0
shortening      ``k``                ``y_E`` to ``y_{N-1}``, which read as +127
==============  ==================  ================================================

Sub-block deinterleave
~~~~~~~~~~~~~~~~~~~~~~

``y_n = d_{J(n)}`` with ``J(n) = P(i) B + (n mod B)``, ``B = N / 32`` and
``i = n div B``, where P is the table of 38.212, 5.4.1.1:

``0 1 2 4 3 5 6 7 8 16 9 17 10 18 11 19 12 20 13 21 14 22 15 23 24 25 26 28 27 29 30 31``

Value ``d_m`` of the packet is ``sat(sum)`` of every LLR that lands on it, or
the default of its position from the table above when no LLR does. The
packet has N values, ``d_0`` first.

Packets and done events
-----------------------

Each packet goes out as ``ceil(V / 32)`` beats, V being 1, 3, 32 or N, with
value ``k`` in lane ``k mod 32`` of beat ``k div 32``. ``tkeep`` is all ones
except on the last beat, where lanes 0 to ``(V - 1) mod 32`` are set. Lanes
without a value carry 0. ``tuser`` holds the TAG in bits 15 to 0, the segment
index in bit 16 (0 except for the second polar segment) and the abort flag in
bit 17, on every beat. Packets leave in job order, segment 0 before segment 1.

After the last beat of a job's last packet has been taken, ``done_valid``
pulses for one cycle with the job's slot. A job of mode NONE, or with DROP
set, has no packet and no done pulse, because the register file does not
wait for that class and the job's record may already be written. Its order
queue entry still keeps the later jobs in order. Done pulses are in job
order.

Structure
---------

=====================  ====================================================================
block                  contents
=====================  ====================================================================
input slice            register slice with a registered ready on the class stream
job queue              two job records
fold path              position tables, a two-stage adder, 32 accumulators of 29 bits, two result entries
triangle ingest        splits each group into chunks of at most four columns, holds a group that takes more than one, and writes each chunk a cycle later
staging buffer         64 banks of 64 x 8 bits, two buffers of 16 triangle columns
flush                  picks up to two complete rows of a 16-column group per cycle and reads them a cycle later
accumulate             bit selection, deinterleave and a read-modify-write, in four stages
segment buffer         two buffers, each two copies of 16 banks of 32 words, two 17-bit entries a word
readout                one address of both copies per cycle, then sum, saturate and undo the layout in two stages
order queue            four entries, the kind (fold, polar or none) and slot of each job
beat queue             five beats, credited by the readout
output slice           register slice in front of ``m_axis``, where quiesce is applied
=====================  ====================================================================

Memories
~~~~~~~~

Every bank is a ``pud_ram_1r1w`` with ``MACRO`` set, so each one is a
register-file macro of the PDK although it is below the wrapper's size
threshold. The wrapper takes the smallest macro that holds the bank's depth.

==============  =========  ============  ======================  ============
memory          instances  words x bits  macro                   bits used
==============  =========  ============  ======================  ============
staging bank    64         64 x 8        ``fakeregfile_64x64``   8 of 64
segment bank    64         32 x 34       ``fakeregfile_32x46``   34 of 46
==============  =========  ============  ======================  ============

The unit places 128 macros, so the three classes place 384. A segment word
holds two entries, laid out so that the lanes of a run that meet in a bank
always meet in one word (see the segment buffer below). The two segment
buffers cannot share a macro, because the accumulation reads one of them
while the readout reads the other, and a macro has a single read port. The
same holds for the two copies, which are both written in one cycle at
different addresses.

The staging banks stay one macro each, with only 8 of 64 bits used, because
no two of them can share a word. The ingest writes up to 16 LLRs of up to
four columns in one cycle, and the end of one column and the start of the
next can be any number of rows apart, so two banks in one word would be
written at two addresses. We enumerated every run of up to 16 positions over
up to four columns, for every start and column length up to 128, which
includes every chunk that the ingest can form, and only 34 of the 2,016 pairs
of staging banks are never written at two addresses in one cycle. The two staging
buffers already share each bank as its top address bit.

Control and pipeline state stays in flops. Its largest parts are the lane and
bank routing of the staging writes and of the segment accumulation, the
forwarding registers of the read-modify-write, the five-beat output queue
and the fold accumulators.

Fold path
~~~~~~~~~

The job's Qm and payload size select two constant tables of 64 entries: the
output (c0, c1 or y, c2, x) of every position ``p < 64`` modulo Q, and ``p mod
Q`` itself. Lane ``k`` of a group then reads position ``pos + k`` from the first
table, and the position of the next group is read from the second at ``pos +
cnt``, so no divider is needed. The Reed-Muller mode uses ``(pos + k) mod 32``
directly. The lane values are masked per output (or rotated onto the 32
outputs for Reed-Muller), summed by a balanced adder tree and added to the
accumulators.

The first stage does not read the binary position. Four copies of it are
kept one-hot, each serving a quarter of the lanes, and the job's output table
is registered when the job starts. The output of lane ``k`` is then an AND-OR
of the one-hot position with the table, and the rotation puts lane ``k`` on
output ``t`` where bit ``(t - k) mod 32`` is set. The negated lane value for a
y position is formed beside this and selected last. The position returns to
zero with the last group of a job, and the job's fields follow the head of
the job queue while the fold and its pipeline are empty, so a job start only
opens the fold and counts the result. Each accumulator is split at bit 16, and the carry into the
upper 13 bits (less the addend's sign) is added a cycle later, which keeps
the long carry chain out of the one-cycle loop. The result is therefore read
two cycles after the last addition. A job may start only when the result
queue will have room for its result and the previous job's last group has
left the pipeline.

Staging buffer
~~~~~~~~~~~~~~

Columns are grouped 16 at a time (group ``g`` holds columns 16 g to 16 g +
15), and each group goes into one of the two buffers in turn. Inside a group,
local column ``c = j - 16 g`` of row ``i`` is kept in bank ``(c mod 4, (i +
c) mod 16)`` at address ``i div 4``, and the buffer index is the top address
bit. With this layout one cycle can write up to 16 LLRs from four consecutive
columns, and one cycle can read two neighbouring rows of 16 columns, without
a bank conflict. Only the last few columns of a triangle are short enough for
a group to span more than four columns, and such a group takes a second
cycle.

The ingest follows the segment in positions rather than in rows and
columns. It keeps the position of the next LLR and, as positions, a window
with the start of the current column and the ends of it and the next seven
columns, together with the lengths of the four columns after those. The
column lengths follow from the shape (the first cE + 1 columns hold T - m
LLRs, the columns up to m hold T - m - 1, and column ``j > m`` holds T - j),
so they never grow, and four columns hold at most 512 LLRs. Positions and
ends are therefore kept modulo 1024, and every difference of them is exact.
For example E = 20 gives the ends 0, 5, 10, 14, 17, 19 and 20, and a first
group of 16 LLRs completes three columns and stops at row 2 of column 3.

In each cycle the ingest subtracts the position from the first four ends,
which gives the distance to the end of each column, and compares the lanes
left in the group with every distance in parallel. The take is the lanes
left, or the distance to the column limit when that is shorter. The
completed columns form a thermometer code, because the ends never decrease,
and its edge is the shift of the window. A chunk stops after four columns,
and at a group boundary when the other buffer is still being flushed. The
ends add up to E, so the segment ends with the chunk that completes column
T - 1.

The decision drives only the position, the column index, a few group flags
and a registered copy of the shift. The window itself shifts a cycle later,
by an AND-OR selection with that registered select, and the chunk in
between reads its first five ends through the same selection. The ends
that enter the window are the last end plus running sums of the registered
lengths, and the lengths that enter are formed from the column index, both
from registers. We chose this split because with the whole window behind
the late select, the unbuffered netlist missed the clock on the fanout of
that select.

The input slice hands a group over as soon as the ingest runs and holds no
other group. A group that the chunk does not finish stays in a hold
register with its lanes left, so the slice's ready never waits for the
chunk decision. The chunk is registered with its lane offsets, its take,
its first row and its distances, and its lanes are mapped to staging rows,
columns and banks in the next cycle, where the banks are written. This
keeps the 16 lanes off the nets of the decision.

At setup the ingest forms the lengths of the first twelve columns and then
the first window. These lengths stay in their registers for the whole job,
so after the end of segment 0 the window is loaded again from them for
segment 1, in a stall cycle of its own, which keeps the late end-of-segment
decision off the loop registers. The bound checker compares the steps of the
window with the column lengths of the shape, checks that the position lies
in the current column, and checks that every segment ends at position E.

A row is complete once its last LLR in the group has been written. Rows
complete from the bottom of the triangle upwards, so the flush walks the rows
of a group from the highest down to row 0. It takes two rows per cycle when
both are complete and one when only the higher is. For every group a
descriptor (buffer, group, top row, ``S_top + 16 g`` and the last columns of
the top two rows) is prepared while the group's first columns are written.
The flush keeps the next two rows and their last columns in registers and
compares them with the write position of the ingest, which is delayed to
match the bank write, so the decision starts from registers. The
descriptors wait in a queue of two entries with read and write pointers, so
the end of a group moves only the read pointer and the entries load on the
early push.

The banks are read a cycle after the decision, from registers of their own,
so none of them loads the decision logic. There is one enable register per
bank phase (bank index less column, modulo 4), and row ``i`` uses only the
banks of phase ``i mod 4``. Each phase's read address is kept four times, one
copy for each group of four banks, so no address register drives more than
four macros. A buffer is free again when row 0
of its group has been taken. Its read still comes first, because the next
group's first write reaches the banks two cycles after the release.

Segment buffer
~~~~~~~~~~~~~~

Each run covers up to 16 consecutive e indices. The run of an even row goes
to copy 0 and that of an odd row to copy 1, and the readout adds the two
copies, so two runs never compete for a bank. Each copy has 16 banks of 32
words, and a word holds two entries (half 0 in bits 16 to 0, half 1 in bits
33 to 17). Value ``d_m`` is kept at address ``m div 32``, in the bank and half
below.

============  ===========================================  ============
N             bank                                         half
============  ===========================================  ============
512, 1024     ``m mod 16``                                 bit 4 of m
32 to 256     ``(m div 2) mod 16``, bit 3 inverted if S    bit 0 of m
============  ===========================================  ============

S is set at address 2 for N = 128 and at addresses 3 and 4 for N = 256, and
clear everywhere else. With this layout, any two lanes of a run of 16
consecutive y (modulo N) that land in the same bank land at the same address,
in the two halves of one word, for every N from 32 to 1024. A run therefore
reads and writes each bank at most once, and two lanes in one word are added
in one read-modify-write. The test ``uci_rr_layout`` checks this table for
every run start and every N, and the bound checker asserts the rule on every
run of the RTL.

For N of 512 and more a run covers at most two sub-blocks, and its lanes
have different ``m mod 16``. Below 512 a run covers several sub-blocks of B <
16 values, and the word pairs the neighbours m and m + 1. For example, N = 256
(B = 8) and y = 20 to 35 covers sub-blocks 2 to 4 (P = 2, 4 and 3), so the
lanes land on m = 20 to 23 at address 0, m = 32 to 39 at address 1 and m = 24
to 27 at address 0. Address 0 uses banks 10, 11, 12 and 13, and address 1
uses banks 0 to 3, so no bank sees two addresses. Without S, N = 128 and N =
256 put two neighbouring sub-blocks of different addresses onto one bank.

We also searched for a layout of four entries a word in eight banks, with a
choice of bank bits and an inversion per address as above, and found none
for N = 64 and N = 512. Four entries would also not fit a 64-bit word with
their touched bits.

The segment fields that bit selection and the deinterleave need (N, the
puncturing offset, the block size) are registered from the head of the
segment queue. The head changes only when a segment ends, and the first run
of the next segment reaches stage 1 at least two cycles after that.

Each entry holds a 16-bit exact sum (at most 256 LLRs fold onto one value,
since E <= 8192 and N >= 32) and a touched bit. Bit selection of each run's
first index takes one stage and the deinterleave of every lane, with its
bank and half, the next. The read-modify-write issues the read of a word in
one cycle, and in the next adds the lane of each half that has one and
writes the whole word back. A half without a lane keeps its entry. The
previous write of each bank is forwarded when it hit the same address. The
readout writes zero to every word it reads. After reset the unit clears all
words in 32 cycles before the first accumulation.

The readout takes one address of every bank of both copies, sums the two
copies of each of the 32 entries, and puts each sum on the lane of its m
(``m mod 32``) by the table above.

A segment's buffer goes to the readout queue when its last run has been
written. The next segment accumulates into the other buffer, and its flush
waits until that buffer has been read out. The flush of a new segment also
waits until the previous segment's end has passed the accumulate stages.

Packet order
~~~~~~~~~~~~

The order queue is written when a job starts, with the job's kind and slot.
Its head decides where the next beat comes from: the fold result queue, the
readout beat queue, or nothing for a job of mode NONE or with DROP set. A
short fold job that follows a polar job therefore waits for the polar
readout.

Latency and throughput
----------------------

The HARQ-ACK budget is 64 cycles from the top-level LLR beat with the last
HARQ-ACK RE to the ``tlast`` of the last HARQ-ACK packet. The ingest and
demultiplexer bring that LLR to this unit in 5 cycles at every modulation
order (at pi/2-BPSK only through the demultiplexer's beat pacing), and we
allow 6, which leaves 58 cycles here. The unit's latency is counted from the transfer of the
job's last group on ``s_llr`` to the transfer of the last ``tlast``, with
``tready`` held high and 16 LLRs per cycle.

==========================================================  ======
case                                                        cycles
==========================================================  ======
SMALL or RM                                                 7
polar, N = 1024, E = 2016 (T = 63, the dense case)          54
polar, N = 1024, E = 1104 (T = 47, T mod 16 = 15)           54
polar, N = 1024, E = 8192 (T = 128)                         54
polar, N = 1024, worst over every T from 16 to 128          56
==========================================================  ======

With the 6 cycles in front, the worst case of one segment is 62 cycles. For
N = 1024 the polar path needs 47 cycles once the last row is flushed: 1 in the input
slice, 1 for the chunk, 1 for the staging write, 1 to pick the rows, 1 for
the staging read, 5 to accumulate and hand the buffer over, 32 readout
cycles, 4 to sum, saturate and queue the beat, and 1 in the output slice. The other 7 to 9 cycles are
the flush of the rows that are still open when the last group arrives: the
full rows of the previous group and the short rows of the last one, at two
rows per cycle. A smaller N shortens the readout to N / 32 cycles.

A payload of two segments (1013 to 1706 bits of HARQ-ACK) whose REs end the
job takes longer. Counted at the top level from the beat with the last LLR,
it takes up to 63 cycles on the large build and up to 57 on the small one,
so the worst case of the block is 63 cycles.

==================================================================  ======  ======
top level, two segments of N = 1024, UCI-only job                   large   small
==================================================================  ======  ======
1,013 or 1,100 bits (G = 2304)                                      61      54
1,250 bits (G = 2592)                                               62      56
1,400 bits (G = 2880), ``make test-top_ack_latency_2seg``           63      57
1,550 bits (G = 3168)                                               62      57
1,706 bits (G = 3456)                                               63      56
==================================================================  ======  ======

The sweep ran ``make test VEC=...`` on the model's vectors of two UCI-only
jobs of each payload at seed 7.

These figures hold when the port is not still busy with an earlier packet and
when the job ends at least 32 cycles after reset (the segment buffer clear).
A polar packet of N = 1024 occupies the port for 32 cycles, so HARQ-ACK
packets of two jobs less than about 40 cycles apart queue behind each other.

The class stream runs at ``LLR_LANES`` per cycle, except for these bubbles:

- 6 cycles at the start of a polar job (triangle setup),
- a second cycle for a group that spans more than four columns or the end of
  segment 0,
- one more cycle after the end of segment 0, to load the loop registers,
- a group boundary while the flush of the group two before is not done (only
  at the end of a triangle, where groups are short),
- the flush of a new segment while both segment buffers wait for readout,
- 5 cycles between two fold jobs, while the last group of the first one
  leaves the adder and accumulator pipeline.

Quiesce, reset and idle
-----------------------

While ``quiesce`` is high the unit keeps taking job records, because the
ingest still runs every queued job (as erasures) and its LLRs must go
somewhere. The quiesce acts at the input of the output slice, so the
beats of an open packet that are already in the slice's register and skid
entry (at most 2) leave as they are. The next beat of the packet has
``tlast`` and the abort bit set (a beat that ends the packet anyway keeps the
abort bit clear). Its remaining beats and every packet that has
not started are dropped, including the packets of records taken during the
quiesce. Every job with payload that was taken still gets its done pulse, in
order. The pulse of a job whose packet was cut or dropped comes when the
job's last group has been consumed, with ``done_abort`` set, so the job's
record gets ABORT. A two-segment job counts as cut when either segment was,
and a packet whose last beat had entered the slice before the quiesce leaves
whole and gives no abort. The
class stream of a job that was taken is still consumed up to its last group,
so the neighbours must still deliver it (erasures will do).

``idle`` is high when no job record is held, no job is open, no packet or
done pulse is pending and every internal pipeline is empty.

Reset is synchronous. It clears every control register and every queue.
While ``rst_n`` is low no ready or valid output is asserted. The first job
record is taken in the first cycle after reset, and the first LLR group one
cycle later, because the input slice's ready is registered.

Verification
------------

The unit testbench drives job records and class streams from vector files,
with random gaps on both inputs and random backpressure on the output. It
expects exactly one done pulse per job with payload, in job order, none for a
job of mode NONE or with DROP, and ``done_abort`` set exactly when the job's
last packet did not leave whole. The
vectors and expected packets come from ``dv/uci_rr/gen_uci_rr.py``, a
reference written from this chapter and 38.212. For repetition without
saturation its polar output is compared with py3gpp's
``nrRateRecoverPolar`` after the triangle step. The bound checkers
``pud_uci_rr_chk`` check the handshakes, the packet framing, staging bank
conflicts, that two lanes of a run meet in a segment bank only in the two
halves of one word, flushes of incomplete rows and queue overflows. They
also recompute the last columns that the flush keeps in its row registers,
and compare the registered segment fields with the head of the segment queue
whenever a run is mapped.

======================  =============================================================================
test                    contents
======================  =============================================================================
uci_rr_small            1 and 2 bits at every Qm, Reed-Muller, NONE and DROP, exact sums of 64,000 LLRs
uci_rr_polar            N from 32 to 1024 with E below, equal to and above N, one and two segments, T mod 16 of 0 and 15
uci_rr_mixed            a mix of every mode with 50% input gaps and 60% backpressure
uci_rr_random           120 random jobs over the whole parameter range
uci_rr_latency          the latency table above, with no gaps and no backpressure, fails above 58 cycles
uci_rr_reset            reset in the middle of a packet, then the whole vector set again from the first cycle
uci_rr_quiesce          quiesce with a packet open, two records taken under quiesce, the aborted beat, done pulses and their abort bit, idle, then the jobs after the release
uci_rr_quiesce_segment  the same with the quiesce cutting the first packet of a two-segment polar job, whose second packet is dropped and whose done pulse has abort
uci_rr_lanes8           the small build's 8 input lanes
uci_rr_layout           the segment buffer layout table, for every N and every run start
======================  =============================================================================

Every test runs with ``make test-<name>`` on fixed seeds.

Status
------

The eight simulation tests above pass in the simulator with the bound
checkers on, at the default seed and at seeds 1 to 5, with every bank in its
macro model, and ``uci_rr_layout`` passes. Verilator's ``-Wall`` lint and
slang are clean for 16 and 8 input lanes, with every waiver commented in the
source. The top-level smoke, customer, part-1, 2-bit HARQ-ACK on a hop
boundary, UCI quiesce, HARQ-ACK latency (dense, pi/2-BPSK and with
backpressure) and random job mix tests (seeds 1 to 3) pass with this unit in
both builds. The HARQ-ACK latency tests measure 35 cycles (dense and with
backpressure) in both builds, 56 (large) and 52 (small) at pi/2-BPSK, and
the random mixes at most 57 (large) and 52 (small).

The two-entry segment words left the unit's ports unchanged cycle for cycle.
We ran the ``uci_rr_mixed``, ``uci_rr_polar`` and ``uci_rr_random`` vectors
on this RTL and on that of release 1.0 with a trace of every handshake and
output beat, and the traces were identical. The mutants of this unit
(``make mutants MUTANT_UNITS=uci_rr``) are all killed.

The unit alone was synthesized at the slow corner
(``make synth SYNTH_TOP=pud_uci_rr SYNTH_F=rtl/uci_rr/uci_rr.f``).

=====================================  ===========================================
figure                                 value
=====================================  ===========================================
cells                                  71,605, of them 10,607 flops and 128 macros
area                                   29,525 µm², of it 19,951 µm² in macros
slack by synthesis's layout estimate   +219 ps
slack of the unbuffered netlist        +123 ps
=====================================  ===========================================

The worst unbuffered paths are the flush's read address registers, each of
which drives 16 staging macros. The chunk loop of the triangle ingest missed
the clock by 60 ps here before its window moved to end positions and its
shift to a registered select. Synthesized for the small build (with
``PUD_SMALL`` defined, so 8 input lanes), the unit has 61,204 cells and the
unbuffered netlist meets the clock by 124 ps.

``make pnr-uci_rr`` placed and routed the unit from the same RTL.

=====================================  ===========================================
figure                                 value
=====================================  ===========================================
routed cells (no fill or tap)          120,520, with 128 macros
die area                               106,227 µm²
setup slack, slow and fast corner      +393.9 ps and +949.4 ps
hold slack, slow and fast corner       +63.0 ps and +2.5 ps
unrouted nets, router DRC violations   0 and 0
equivalence of the routed netlist      proved (exit 0)
netlist test                           ``uci_rr_mixed`` vectors pass from unknown values
layout time                            2,446 s on four threads, on a loaded machine
=====================================  ===========================================

The fast-corner hold slack of 2.5 ps is on a read enable of the staging
flush, which drives its macros through one inverter. Hold repair aims at 30
ps for this unit, and routing took the rest off, but no path is negative.

Release 1.0 placed 192 macros here, because its segment words held one entry
(128 banks of 32 x 17 bits). Before the banks moved into macros the unit took
about 461,000 cells and 66,000 µm².
