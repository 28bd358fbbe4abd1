HARQ buffer manager
===================

``pud_harq`` keeps the soft values of every code block in the external HARQ
buffer. For a retransmission it reads the block's old values, adds the new
ones from the UL-SCH rate recovery with saturation, hands the sum to the
engines and writes back the lines that this transmission reached. For a new
transmission it reads nothing and writes every line. The hard part is the
ordering: reads come back out of order across IDs, and two jobs on one HARQ
process must behave as if they ran one after the other.

The unit is built from these parts, each in its own file:

===================  =====================================================================
module               job
===================  =====================================================================
``pud_harq_hazard``  block table in job order, with the address dependencies of each block
``pud_harq_rd``      read issue, one 16-line AR burst per free reorder slot
``pud_harq_rob``     reorder buffer (one slot per read ID), R channel and stray R beats
``pud_harq_cmb``     combine pipeline, 4-bit codes, engine stream and burst commands
``pud_harq_wr``      write issue (AW, W, B), block retirement and stray B beats
``pud_harq_lineq``   write line queue in RAM, used by the write issue
``pud_harq_resume``  resume records, resume reads and stream, park ring pointers
``pud_harq_pin``     pin list of parked 8-bit blocks, one entry per job slot
``pud_harq_jobs``    job reports, in table order or when a job's last resume read completes
===================  =====================================================================

Ports
-----

======================  ====  ==================================================================
port                    dir   meaning
======================  ====  ==================================================================
``s_blk_*``             in    one ``PUD_HBLK`` record per code block, in job order
``s_cbl_*``             in    NLINES lines per block in line order, ``touched`` and ``last``
``m_ld_*``              out   NLINES combined lines per block in line order, ``last``
``m_axi_harq_*``        mstr  AXI4, 40-bit address, 256-bit data, 5-bit ID
``s_pbit_*``            in    one park decision per block record, in job order (1 parks)
``s_lord_*``            in    one lord bit per block on ``m_ld``, in ``m_ld`` order (1 resumes)
``s_rblk_*``            in    one ``PUD_HBLK`` record per parked block, in park order
``park_base``           in    PARK_BASE, byte address of the park ring
``park_blocks``         in    PARK_BLOCKS, slots in the park ring
``urgent_pending``      in    level, an URGENT job is fetched and not all its blocks decided
``resume_hold``         out   level, the scheduler must send no resumed block, see `Resume hold`_
``err_valid``           out   one-cycle pulse per job, see `Job reports`_
``err_slot``            out   job slot, valid with ``err_valid``
``err_flags``           out   HARQ_AXI if any read or write of the job saw an error, ABORT after a quiesce
``stray_valid``         out   one-cycle pulse per dropped stray R or B beat
``axi_err``             out   count (0 to 2) of R beats and B responses with an error this cycle
``quiesce``             in    level, stops new requests
``idle``                out   level, see below
======================  ====  ==================================================================

Of the block record we use ADDR, NLINES, COMBINE, HARQ4, SLOT and LAST_CB.
The CB index is ignored, and LAST_CB must be set on the last block of every
job. NLINES counts lines of 32 values in both formats and must be 1 to 792. The prefetch of a block starts when its record is
taken, so the front end sends records as early as it can. Lines pass a
two-entry input register, and they wait there until the record of their block
has been taken. ``s_cbl_last`` must be set on line NLINES - 1 of each block.
The unit counts lines itself, and a bound checker compares the flag with that
count.

Memory layout
-------------

A block's region starts at ADDR, the byte address in the record (UE base +
process x process stride + block index x 25600, all 512-byte aligned). Line
``L`` (0 <= L < NLINES) sits at ``ADDR + 32 L`` and holds values ``32 L`` to
``32 L + 31``. Value ``32 L + i`` is in bits ``8 i + 7`` to ``8 i`` of the
line, as 8-bit two's complement in [-127, 127]. For example, value 100 of a
block is byte 4 of line 3, at ``ADDR + 100``.

Lines are grouped into bursts of 16 counted from the start of the block.
Burst ``b`` covers lines ``16 b`` to ``min(16 b + 15, NLINES - 1)`` at
``ADDR + 512 b``, so only the last burst of a block can be shorter. Because
ADDR is 512-byte aligned, no burst crosses a 4 KB boundary. Every burst is
INCR with ``arsize`` and ``awsize`` 5 (32 bytes).

A block with HARQ4 keeps 4-bit codes, and its region (block index x 12800
bytes from the process base) holds ``M = ceil(NLINES / 2)`` memory lines.
Memory line ``m`` holds the lines of values ``2 m`` (bits 127 to 0) and
``2 m + 1`` (bits 255 to 128), value ``i`` of a line in bits ``4 i + 3`` to
``4 i`` of its half. The bursts are counted in memory lines as above, so
burst ``b`` covers memory lines ``16 b`` to ``min(16 b + 15, M - 1)``, that is
lines of values ``32 b`` to ``32 b + 31``. For example, value 100 of a 4-bit
block is in line 3 of values, which is the upper half of memory line 1, in
bits 19 to 16 of that half (bits 147 to 144 of the line at ``ADDR + 32``).
The interface chapter gives the code and the companding table, which the RTL
takes from the ``PUD_H4_LEVEL1`` to ``PUD_H4_LEVEL7`` definitions.

Normal operation
----------------

Block table
~~~~~~~~~~~

Every record enters the block table when it is accepted, whether it combines
or not, and leaves it in job order once its write-back is complete (see
`Write-back`_). The table holds 8 blocks. While it is full, ``s_blk_ready`` is
low. When a record enters, the table notes every older entry with the same
ADDR. Two blocks with different ADDR never overlap, because regions are 25600
bytes apart and a block takes at most 792 x 32 = 25344 bytes (12800 and
12672 bytes in 4-bit storage). Software must not give two processes
overlapping regions, as the interface chapter already requires. Blocks of one
process in different formats can overlap without sharing ADDR, and they are
not ordered against each other. Such a pair only meets when a combining job
reads a region in the other format, which the interface chapter leaves with
wrong soft values.

Prefetch
~~~~~~~~

The read issue walks the table in order. It skips a block without COMBINE.
For a block with COMBINE it issues one AR per burst, in burst order, once all
of these hold:

* every older block with the same ADDR has left the table,
* the reorder slot of the next ID is free,
* as many cycles have passed since the AR before it as that burst has beats,
* ``quiesce`` is low and no AR is waiting for ``arready``.

IDs are used in rotation 0, 1, ..., 31, 0, and so on, and ID ``n`` always
reads into reorder slot ``n`` (16 lines of 256 bits, 512 lines in all). Up to
32 bursts are outstanding, and the prefetch runs across block boundaries. The
next block waits only if it conflicts with an older one. A slot is busy from
the cycle its AR is raised until the combine has used the slot's last line.
Its burst is open from the cycle the AR is accepted until its last R beat,
counted against ``arlen`` (``rlast`` is not used). R beats of one ID arrive
in order, beats of different IDs in any order and interleaved. ``rready`` is
high whenever the unit is out of reset. Each beat is registered and written
into its slot in the next cycle, and whether it belongs to an open burst is
decided from the state of its ID in the cycle it arrives.

The AR address comes from registers alone. The block table keeps the
address of the block at the prefetch pointer in a register of its own,
loaded like the combine pointer's fields (see `Combine`_), and each burst
after a block's first takes the address that the burst before it left, 512
bytes on. The table decode and the address adder therefore stay out of the
path into the AR register, which set the whole top's timing otherwise.

The spacing of the ARs matches the R channel, which carries one beat a cycle.
Reads that start into an empty reorder buffer would otherwise raise 32 ARs in
32 cycles. The memory then holds all of them at once and may return their
beats interleaved, so the first burst that the combine needs can be among the
last to complete. Before the spacing, the third job of
``top_h4_retx_train_low_mem70`` waited 384 cycles at seed 7, 120 more than
its wait for a code-block buffer, because the first block's combine waited
that long for its first bursts. Once the combine runs, it frees a slot every
16 lines, so the spacing costs nothing there.

Combine
~~~~~~~

The combine takes one line per cycle of the block at the head of the
uncombined blocks. A line starts when the input register holds it, its old
line is in its slot (or the block has no COMBINE), and the engine queue, the
line queue and the burst command queue all have room for it. Room is counted
in credits that a line takes when it starts and that come back when it leaves
each queue. Two cycles later every value ``i`` of the line is

    ``out[i] = min(127, max(-127, old[i] + new[i]))``

where ``old`` is the value read from memory, or 0 when the block has no
COMBINE or the R beat of that line had an error response. The rate recovery
sends 0 for positions it did not reach, and -128 for the positions of the
last line past the end of the block (NF_LEN). A new value of -128 gives
``out[i] = 0`` whatever the old value, so those positions are written as 0
even where a longer block left values in the region. For example, a block
of NF_LEN = 1250 has NLINES = 40, and values 2 to 31 of line 39 come out as
0. Other new values are never -128, so a new transmission is written as it
arrives.

Every combined line of a streamed block goes to ``m_ld`` in order, with
``last`` on line NLINES - 1. ``m_ld`` has a 4-line output queue. The
preemption chapter and `Parking and resuming`_ below say which blocks stream.

The start of a line is decided late in the cycle, so two things are kept off
its path. The block table holds the fields of the block at the combine
pointer (ADDR, NLINES, COMBINE, HARQ4) in registers of their own. Each cycle
they load either the entry at the pointer or the one after it, both read from
the registered pointer with a record being pushed in their place, and the
start only picks which. The reorder buffer's RAM is addressed from copies of
the read ID and the line position, because its macro pins would otherwise
load the same registers that the slot lookup reads. Every copy is checked
against the value it stands for in every simulation (``pud_harq_copy_chk``),
and no port of the unit sees them.

The reorder buffer is built as four RAMs of 128 lines, one macro deep each,
selected by the upper two bits of the read ID. The row of the last read is
held in eight registers, one for each 32-byte slice of the line, all loaded
from the same read address, so no register drives the select of all 256
bits into the combine. The copies are loaded together, and a bound assertion
(``pud_harq_row_chk``) checks that every copy equals slice 0's as each
read's data comes out.

Counts that step on a handshake gated by reset form their next values from
the register alone, and the late step only picks one, because ``rst_n``
reaches those handshakes late through its buffer tree. These are the
combine's credits, the open B count, the line queues' levels and read-ahead
room, the park counts, the resume hold's owed count and the job reports'
parked counts. The count of resume decisions is taken a cycle after the lord
handshake, from a register of the decision, and the ID split compares the
park count with that count plus the registered decision, so the split is the
same as with the count taken at the handshake. The start itself takes the offers of the input
register and of the pbit and lord queues from their levels and has no reset
term, so ``rst_n`` stays off the wide enables behind it. Every control
register that a start steps is reset, and the queues pop only while their
own valid is high, so the ports see no difference in reset.

4-bit blocks
~~~~~~~~~~~~

A block with HARQ4 still goes through the combine one line of 32 values per
cycle, and ``m_ld`` sees the same 8-bit sums as in 8-bit mode. The combine
reads each memory line from the reorder buffer twice, once for each half,
and stage 1 expands the 32 codes of the half to their levels (a negative zero
gives 0) before the saturating add above. The reorder slot is freed with the
upper half of the slot's last memory line, or with the block's last line.

Stage 2 compresses the sum to the nearest level, with ties toward the smaller
magnitude and index 7 above the largest level. Its sign is set only on a
non-zero index, so a negative zero is never written. A lower half waits in a
register until its upper half has been compressed, and then the two go to
the write issue as one memory line, with one strobe flag per half. A block
that ends on a lower half (odd NLINES) sends its last memory line with codes
0 in the upper half and the lower half's strobe flag on both halves, so the
codes past the block end are written as 0 whenever the last line is written.
The positions past NF_LEN inside the last line come out of the add as 0 and
compress to code 0, as in 8-bit mode.

Every line takes a line queue credit when it starts, and a lower half that
is not pushed gives its credit back from stage 2, so the block end does not
have to reach the credit counter in the cycle the line starts.

Write-back
~~~~~~~~~~

The combined lines are also queued for writing (40 lines). A block without
COMBINE writes every line with all strobes on. A block with COMBINE writes
the lines with ``touched`` = 1 with all strobes on, and the other lines of the
same burst with all strobes off, so their memory contents do not change. A
burst in which no line is touched is not written at all. For a 4-bit block
the same holds per half: the 16 strobes of a half go on when its line of
values is touched or the block has no COMBINE. The AW of a burst is
raised only when all of its lines are in the queue, so a W burst never waits
for the rate recovery. W beats of a burst follow its AW, and bursts are
written in combine order.

Every write uses AWID 0. AXI keeps writes with one ID in order, which keeps a
younger block's write to a line behind an older block's write to it, and
returns B responses in order. A block is complete when the B response of its
last written burst has arrived, or, if its last burst was not written, as
soon as every earlier burst of it has its B response. The completion queue
holds 32 bursts, written or not, in combine order.

Ordering guarantees
-------------------

Jobs that share a HARQ region behave as if each job's reads and writes
happened in ring order. A combining block always reads the write-back of
every earlier block on its ADDR, and never a later one. The rules that give
this are:

#. A read of block ``n`` is issued only after every older block with the same
   ADDR has left the table, that is, after the last B response of its writes.
#. A write never waits for a read. A write of block ``n`` can only start after
   block ``n`` was combined, which needs every older block to have been
   combined, and so every older read of that line to be complete.
#. All writes use one ID, so writes to one line reach memory in job order.
#. Blocks are combined, handed to ``m_ld`` and retired in job order.

For example, with job 5 a new transmission on process 3 and job 6 a
retransmission on the same process, job 6's prefetch waits until job 5 has
combined its last line and received the B response of its last burst. With
both jobs combining, job 6 again waits for job 5's write-back, so it adds to
job 5's sum and not to the buffer as it was before job 5.

Because a block's prefetch waits for the older block to complete, two
back-to-back transmissions of one TB combine more slowly than blocks on
different processes. The second block's reads start only after the first
block's last write response, so its first line waits about two memory
latencies after the first block's last line.

Parking and resuming
--------------------

The scheduler decides for every block whether it streams to an engine or
parks, and it tells us with one pbit per block record, in job order. It
also sends one lord bit per block that will appear on ``m_ld``, in the order
they appear there: 0 for the next streamed block of the combine, 1 for the
next resumed block. The preemption chapter gives the rules the scheduler
follows. Here we describe what the HARQ manager does with the bits.

Decisions and line order
~~~~~~~~~~~~~~~~~~~~~~~~

Both bit streams enter 8-entry queues. The combine takes a block's first line
only when the block's pbit is at the head of its queue, pops the pbit with
that line and keeps the decision for the rest of the block. A streamed line
starts only while a lord bit of 0 is at the head, and the block's last line
pops it. A resumed line leaves only while a lord bit of 1 is at the head, and
the resumed block's last line pops it. So ``m_ld`` carries whole blocks in
exactly the lord order, and the combine of a streamed block waits while a
resumed block is ahead of it on ``m_ld``.

Without URGENT jobs every pbit and lord bit is 0 and they come with the
scheduler's decision, ahead of the block's first line in every run we traced,
so the unit then behaves cycle for cycle as before (``make trace-release``).

Parking
~~~~~~~

A parked block is combined and written back exactly as a streamed one, but
its lines do not go to ``m_ld`` and it takes no ``m_ld`` credit. After its
write-back an 8-bit region holds the block's decoder input, except that the
values past NF_LEN in the last line keep their old contents when that line
was not touched. The engine ignores those values, so a resumed block decodes
exactly like a streamed one.

A parked 4-bit block also writes every combined 8-bit line to a slot of the
park ring, line ``L`` at ``PARK_BASE + 25600 x slot + 32 L`` with all strobes
on, in bursts of 16 lines as for an 8-bit region. Slots are taken in rotation
modulo PARK_BLOCKS at the block's first line, and a slot is free again once
its resume read has completed. While every slot is taken, the block's first
line waits, and the input with it. The ring copy has its own 32-line queue
in front of the W channel. Its burst commands follow the region's burst
commands by one cycle, and the line after a copy burst's last line waits one
cycle so that the two never meet. The W channel then carries 1.5 beats per
line, so a parked 4-bit block combines at about two lines in three cycles.
The block counts as written back, and leaves the table, at the last B
response of its region and ring bursts together.

Pins
~~~~

A resume read must see the parked block's own write-back, so no younger job
may write the region in between. Each job slot has one pin entry, holding the
range of 512-byte units from the job's oldest parked 8-bit block to the end
of its newest one, and a count of those blocks. A block joins the entry at
its first combined line, so the pin is in place before any younger block can
have a burst behind the parked block's write-back. A pin taken at the last B
response would miss a younger job without COMBINE, whose writes follow at
once on the same write ID. Resume reads complete in block order within a
job, so each completion takes one block off the start of the range (50
units, one 25,600-byte block), and the entry is free once its count is 0.

When a burst command is formed we compare its unit with every active pin of
another slot and keep the result as a 16-bit mask with the command. The
write issue raises the burst's AW only while no pin of the mask is still
active, and every later burst waits behind it, as writes keep their order.
A pin set after the command was formed belongs to a younger block and is
not waited for. Writes of the parked job itself never wait for its own pin,
and reads never wait for a pin, because a pinned region already holds its
final values. A 4-bit block pins only its ring slot, which the ring pointers
protect.

A job's entry can also cover a block of it that streamed between two parked
ones, so a younger write of that block waits for the later resume read too.
That costs time but cannot deadlock, as the Murphi parking model shows.

For example, job A parks two 8-bit blocks on process 3 of UE 0, an URGENT
job runs, and job B, a new transmission on the same process, parks behind
them. B's first burst waits at the AW stage until A's block 0 has been read
back, and B's bursts over A's block 1 wait for that read too. ``harq_park_pin``
runs this case four times.

Resume reads
~~~~~~~~~~~~

Resume records arrive in park order and are kept in a table of four. The
read of a block starts once its park write-back is complete, counted as
parked blocks that have left the block table against resume reads started,
both in park order, and once it is no more than one block ahead of the
resume stream. It reads NLINES lines from ADDR, or from the block's ring
slot for a 4-bit block, in bursts of 16 lines. The stream hands the lines to
``m_ld`` in line order when the block's lord bit comes up, with no combine and
no write. A block's read is complete when the last beat of its last burst
has arrived. That releases its pin or ring slot, and counts it off for its
job report.

The reorder buffer has one read port. A resumed line that is ready takes it
first, and the combine waits that cycle if it needs an old line.

Read IDs while parking
~~~~~~~~~~~~~~~~~~~~~~

While ``urgent_pending`` is high, and from the cycle a pbit of 1 is taken
until every parked block's resume read has completed and its lord bit of 1
has been taken, combine reads keep to
IDs and reorder slots 0 to 15 and resume reads to 16 to 31, each half in
rotation and freed by its own consumer. The scheduler raises
``urgent_pending`` from an URGENT job's fetch until its last block is
decided, so the blocks behind an URGENT job mostly prefetch in the lower
half already. After
ID 15 the combine then goes on at 0, and its consumer follows a flag set with
that choice. If parking begins while the combine is in the upper half, its
read issue stops until it holds no slot and then both restart at 0. Resume
reads wait for any upper slot that the combine still holds. With nothing
parked, combines use all 32 IDs as before.

We keep the split until the lord bit because a resume read can complete
before its block is sent. A block behind it could then prefetch on the
upper IDs, park under the scheduler's second rule and, in 4-bit format, wait
for a ring slot that only a resume read on those IDs frees.

Each half holds 256 lines, so against 400 cycles of read latency the combine
and the resume reads each run at about 0.64 lines per cycle while parking
lasts. A retransmission on the large build then keeps up with the ingest
only while E is at least about 0.78 x (Ncb - F), against (Ncb - F) / 2 with
nothing parked. A slot is held for the latency, its 16 beats and its 16
lines on ``m_ld``, about 432 cycles at 400 cycles of latency, so the resume
stream alone gives about 256 / 432 = 0.59 lines per cycle. When combine
reads run at the same time, the two take turns at the AR channel and share
the R channel's one line per cycle. ``harq_park_big`` resumes five parked
792-line blocks once the input has ended, with a read latency of 380 to 400
cycles, and fails below 0.55 lines per cycle. It measured 0.602 at seed 7
and 0.605 at seed 1 (``make test-harq_park_big``).

Resume hold
~~~~~~~~~~~

A block can still sit on upper IDs when the split starts, if its prefetch
ran before. Its IDs free only when it is combined, and it is combined only
after its pbit has come. If the scheduler sent a resumed block first, the
resume read would wait for those IDs, and the block's lines, once its pbit
of 0 had come, would wait behind the resume on ``m_ld``. So we raise
``resume_hold`` while a block record has been taken whose pbit has not
come and the combine holds an upper slot or its next ID is in the upper
half (15 counts, as the next issue may step to 16). The count of such
records drops below 0 while pbits lead, and the hold is formed from flops
only, because the scheduler's dispatch reads it in the same cycle. The
hold is wider than the hazard: it also covers an upper slot of an older
block whose pbit has come, which frees without any resume.

For example, a parked block P of 17 bursts takes IDs 0 to 16 and the block
X behind it, whose pbit is late, takes 17 to 20 before P's pbit of 1
arrives. P's resume read would start at ID 16 and wait at 17. With the hold
the scheduler decides X first, X streams and frees 17 to 20, and P then
resumes. ``harq_park_late`` runs this case, and without the hold it stops
after P's first 16 lines.

Job reports
~~~~~~~~~~~

Blocks leave the table in job order, parked ones included, at the last B
response of their write-back. A job whose LAST_CB block leaves is reported in
the next cycle, as before, unless some of its blocks are parked and not yet
read back. Each job slot counts its parked blocks from their write-back to
the completion of their resume read. A job that still has such blocks waits,
and the completion of the last of them reports it in the next cycle that has
no report from the table. So a job without parked blocks is reported exactly
as before, and jobs with parked blocks can be reported after younger jobs.
``err_flags`` has HARQ_AXI when any combine read, write or resume read of the
job had an error response.


Errors and strays
-----------------

An R beat with an error response (``rresp[1]`` set) is taken as a line of
zeros and marks its block. A B response with an error marks the block whose
burst it completes. Every such R beat and B response also counts once on
``axi_err``, one cycle after it arrives for a B response and two for an R
beat. A stray beat counts only as a stray. In a 4-bit block the line of
zeros holds codes 0, so both of its halves combine with old values of 0. An
R beat of a resume read with an error response also goes to ``m_ld`` as a
line of zeros and marks the job.

We report every job once, when its LAST_CB block leaves the table:
``err_valid`` is high for one cycle with the job's SLOT in ``err_slot``, and
``err_flags`` has HARQ_AXI when any block of the job was marked. Reports come
in job order. A report sent once ``quiesce`` has been high since the last
reset also has ABORT, because the job's writes may have been cut. The register file waits for this report before it writes the
job's completion record. This matters because the report comes after the
last B response, which can be long after the engine has finished the block
and the TB packet has left. A failed read never stops the combine.

An R beat whose ID has no open burst, and a B response whose ID is not 0 or
that arrives with no written burst waiting, is accepted, dropped and counted
with a one-cycle ``stray_valid`` pulse. If a stray R beat and a B response
arrive in the same cycle, ``bready`` is held low for that cycle, so every
stray gives its own pulse. A written burst counts as waiting for its B
response from the cycle its AW is accepted.

Quiesce and reset
-----------------

While ``quiesce`` is high:

* no new AR or AW is raised, and one already raised stays until it is
  accepted, as AXI requires,
* the combine keeps taking lines, so the rate recovery and everything in
  front of it can empty, and every combined line still goes to ``m_ld``,
* a burst whose AR was raised before the quiesce combines with its old lines
  as usual, and a burst of a COMBINE block whose AR was never raised
  combines with old values of 0 (its reorder slot is not used),
* every burst command that reaches the head of the write issue without an AW
  is dropped with its lines, as if no line of it were touched,
* bursts whose AW was raised finish their W beats, and every beat that enters
  the W output register while ``quiesce`` is high has all strobes off (up to
  two beats registered before it keep theirs),
* R and B responses are taken until nothing is open,
* no resume read is started and one under way stops at its next burst,
  resume records are still taken (and dropped once the table is full), and
  a resumed block whose lord bit comes up streams its lines, with zeros for
  every burst whose read was never issued.

Parked blocks are not resumed after a quiesce, so their jobs are never
reported. The register file gives them ABORT records. The unit still needs
the resume record of every block whose lord bit of 1 was sent, quiesce or
not, because that block holds ``m_ld`` for the blocks behind it until it has
streamed.

We tell the two kinds of burst apart by the reorder slot at the combine's
read ID. Slots are allocated and used in rotation, so the bursts whose AR
was raised and not yet combined are exactly the busy slots from that ID on.
An AR raised in the cycle before ``quiesce`` rises already shows as busy.
These rules hold for 4-bit blocks too, with their bursts counted in memory
lines, and a burst command of a 4-bit block is dropped with all of its
memory lines.

``idle`` is high when no AR or AW is waiting, no read burst is open, no W beat
is owed and no B response is owed, and the unit holds no block at all. Under
quiesce this happens once the lines of every block taken have passed. A
block cut by a quiesce leaves its region partly written, so its HARQ
contents are undefined, and its job completes with the ABORT flag. The read
issue stops while the combine goes on, so after a quiesce the unit must be
reset before it takes new block records. Clearing ``quiesce`` without a
reset is not supported.

A reset clears every table, queue and counter, the park decisions, pins,
resume records and park ring pointers included. During reset every ``valid``
and ``ready`` output of the unit is low. After reset the read IDs start again
at 0. An R beat from before the reset is dropped as a stray only while its ID
has no open burst. Once the unit reads again on that ID, the old beat would be
taken as data. After a reset without a quiesce, either the interconnect must
be reset too or no new block record may be sent until the longest memory
latency has passed.

Sizes and rates
---------------

==============================  ==========  ===============================================
item                            size        storage
==============================  ==========  ===============================================
block table                     8 blocks    flops, ADDR compare on entry
line input register             2 x 258     ``pud_fifo``
reorder buffer                  512 x 256   four ``pud_ram_1r1w`` of 128 x 256
write line queue                40 x 258    ``pud_ram_1r1w`` and a two-entry output buffer
burst commands, W bookkeeping   4 each      ``pud_fifo``
completion queue                32 bursts   ``pud_fifo``
engine output queue             4 x 257     ``pud_fifo``
pbit and lord queues            8 x 1 each  ``pud_fifo``
resume records                  4           flops
pin list                        16 entries  flops, two 31-bit compares per entry
park ring copy queue            32 x 256    ``pud_ram_1r1w`` and a two-entry output buffer
==============================  ==========  ===============================================

The combine runs at one line per cycle while the old lines keep up.
Prefetching 32 bursts of 16 lines against 400 cycles of read latency gives
512 lines per 400 cycles, so the 256-bit R channel (one line per cycle) is the
limit. The combine starts on a block's first line once the first beat of its
first burst has arrived, so a retransmission sees one memory latency before
its first line, which the front end hides by sending the record early.

4-bit storage halves the memory traffic but not the combine time. A block
still takes NLINES cycles through the combine, one line of 32 values per
cycle, and its R beats arrive at half that rate. A retransmission therefore
keeps up with the large build's ingest of 16 LLRs per cycle only while E is
at least ``(Ncb - F) / 2``, as in 8-bit storage. For example, at BG1 and
Zc = 384 (Ncb - F = 25344, 792 lines) the limit is E = 12672. At E = 8448 the
ingest brings the block in over 528 cycles, the combine needs 792, and the
input runs at two thirds of its rate. ``harq4_perf`` measures the combine
rate of a 4-bit retransmission. The interface chapter gives the figure and
how it scales with a memory that returns fewer beats.

The reorder buffer is also what a burst's latency has to fit into. A burst
reuses the slot of the burst 32 places before it, which is freed only when
that burst has been combined, so with the combine at one line a cycle its AR
is raised about 495 cycles before the combine needs its first line. At 400
cycles of latency that leaves about 90 cycles for the 16 beats, which is
plenty when bursts return in the order they were asked for. The keep-up
figure of the interface chapter (HARQ soft buffer) therefore holds for a
memory that returns each burst whole, in the order of its AR, at a fixed
latency of at most 400 cycles and one beat a cycle, and, scaled, for the
same memory ready 7 cycles in 10 on a fixed pattern.

A memory that interleaves the beats of many bursts, or whose latency varies
from burst to burst, can take longer, and then the combine waits at the head
of the buffer while R beats of younger bursts fill the slots behind it. No
cycle of the R channel is wasted while a beat is due, but the combine cannot
make up the wait, because it never runs faster than one line a cycle. At the
threshold, where the channel runs at its rate, such a memory stalls the
input by its lateness, and no stall bound is given there. A larger reorder
buffer, with its slots no longer tied to the read IDs, would widen the
margin by 16 cycles for every 512 bytes of RAM, but a channel loaded to its
rate would still lose the cycles of a late burst.

Models and decisions
--------------------

The ordering was model-checked in Murphi before the RTL was written, with
two jobs on one process, two lines or three lines per block and two read IDs
(``model/murphi``). The message model sends AR, R, AW with W, and B as
messages, and any message that the manager does not expect is an error. The
pipeline model runs the unit's tables and queues cycle by cycle. Both check
that each combine reads the latest older write-back, that memory ends as ring
order leaves it, that no write starts while an older read of its burst is
open, and that the models never deadlock. The pipeline model also checks that
every line is combined exactly once, from the slot of its own burst.

What the models found while the rules were being settled, and what we
decided:

* Releasing a block's dependency when its lines are combined, rather than at
  its last B response, lets the younger prefetch read the old buffer. The
  dependency is held until the last B response.
* With a write ID per burst the interconnect may reorder two writes of one
  line. A combining job followed by a new job on one process then leaves the
  older job's values in memory. All writes use one ID.
* Freeing a reorder slot when its last R beat arrives, rather than when the
  combine has used it, lets the read issue reuse the ID early and hangs the
  pipeline. A slot is freed by the combine.
* A write never needs to wait for a read, because the combine is in job order.
  The pipeline model checks this as an assertion instead of a stall.

Each of these cases is a directed test (``harq_r1`` for the first two,
``harq_ooo`` and ``harq_random`` for the third, which the proof below also
catches).

Verification
------------

The unit testbench (``dv/harq``) drives records and lines from a Python
reference model written from this chapter, with random gaps on the inputs and
random ``ready`` on ``m_ld``. The memory model (``dv/common/pud_axi_mem.sv``)
takes each read at AR acceptance and returns it after a random latency of up
to 400 cycles, with beats of different IDs interleaved. A write burst lands in
memory only when its B response is sent, and B responses of different IDs may
pass each other. Every channel has random ready. Every test checks each
``m_ld`` line, the final memory, every job report with its flags, the number
of error beats on ``axi_err`` and the stray count, and
offers a block record in the first cycle after reset. The bound checker
``pud_harq_chk`` runs in every test.

==============================  ===================================================================
test                            case
==============================  ===================================================================
``harq_r1``                     new then combine, combine then combine, combine then new, C of 1 and 3
``harq_random``                 80 random blocks on six regions, latency up to 400
``harq_ooo``                    the same with short latency and no backpressure, so bursts overtake
``harq_error``                  error responses on R and B, job reports of jobs with 1 to 3 blocks
``harq_stray``                  40 stray R beats and 20 stray B responses
``harq_reset_keep``             reset with reads open, memory not reset, late beats counted as strays
``harq_reset_mem``              reset with reads open, memory reset too
``harq_quiesce``                quiesce with reads open and a write burst half sent, then reset
``harq_backpressure``           ready at 30 % on AXI and 25 % on ``m_ld``
``harq_perf``                   792-line retransmission, lines per cycle through the combine
``harq_random_init``            ``harq_random`` with the unit started from a random state
``harq4_r1``                    4-bit new then combine, C of 1 and 3, blocks of 17 to 792 lines, and
                                combining blocks that reach 30 % of their lines, so half lines go
                                out with their strobes off
``harq4_bursts``                4-bit blocks of 1 to 32 lines (every length of the last burst with
                                both line parities) and of 791 and 792 lines, new then combine, and
                                three adjacent 792-line blocks of one process up to the region end
``harq4_random``                80 random blocks, 8-bit on one UE and 4-bit on the other, latency up
                                to 400
``harq4_ooo``                   the same with short latency and no backpressure, so bursts overtake
``harq4_error``                 the same with error responses on 16 read lines and 10 write bursts
``harq4_reset_keep``            reset with 4-bit reads open, memory not reset
``harq4_reset_mem``             reset with 4-bit reads open, memory reset too
``harq4_quiesce``               quiesce with 4-bit reads open and a write burst half sent, then reset
``harq4_quiesce_read``          quiesce while an AR of a 4-bit block waits for ``arready``
``harq4_backpressure``          ``harq4_random`` with ready at 30 % on AXI and 25 % on ``m_ld``
``harq4_tail``                  4-bit blocks that end inside their last line, on regions that hold
                                old codes everywhere, combining or not, last line touched or not
``harq4_write_stall``           mostly new transmissions of 100 to 300 lines against 8 % ready on
                                AXI, so the write line queue fills in both formats
``harq4_perf``                  ``harq_perf`` with a 4-bit block
``harq_park``                   40 jobs, a quarter URGENT, blocks parked as the scheduler parks them
``harq_park_ooo``               the same with short latency, no backpressure and no gaps in the bits
``harq_park_error``             the same with error responses on 12 lines and 8 write bursts, which
                                resume reads of those lines meet too
``harq_park_pin``               four rounds of a parked job A, an URGENT job, and job B writing A's
                                region, combining or new, so B's writes wait for A's pins
``harq_park_big``               five parked 792-line blocks, resumed back to back, with the resume
                                rate
``harq4_park``                  five 4-bit blocks parked at once into a ring of two slots, then 40
                                jobs of both formats
``harq_park_backpressure``      ``harq_park`` with ready at 30 % on AXI and 25 % on ``m_ld``
``harq_park_quiesce``           quiesce with parked blocks, resume reads and a write burst open
``harq_park_quiesce_resume``    quiesce while a resume read has bursts left to issue
``harq_park_reset``             reset with parked blocks and reads open, memory not reset
``harq_park_restart``           a 20-burst retransmission, 16 new transmissions and an URGENT job, so
                                the split of the read IDs starts with the combine in the upper half
``harq_park_late``              a 17-burst block parks and the URGENT block behind it, which
                                prefetched on IDs 17 to 20, gets its pbit 1000 cycles late, while
                                the testbench wants to resume; the resume must be held
==============================  ===================================================================

The parking tests drive a behavioural scheduler side. It sends the pbits in
block order, a 0 with its lord bit in the same cycle, and a resume (a lord
bit of 1) for the oldest parked block at random, or at once while the pbits
are held up, the park ring is full as the scheduler counts it, or more than
12 blocks wait. A block of a job without URGENT streams only once every
parked block has been resumed, as the scheduler's second park rule gives,
and ``urgent_pending`` is high while an URGENT block lies among the next
eight blocks to be decided. It sends no resume while ``resume_hold`` is
high, unless the next block must park and waits for the ring.
``harq_park_late`` also holds every pbit until 21 read bursts have been
accepted, gives block 1's pbit 1000 cycles after block 0's, raises
``urgent_pending`` only once the URGENT block is next, and fails unless a
resume was held.
Resume records follow their park at random gaps. Which blocks park comes
from the reference script, which follows the scheduler's rules with an
URGENT job fetched up to six blocks ahead of its first block, and gives an
URGENT job no URGENT when it would share a region with the ten jobs before
it or two of those share one, as the front end does. The testbench checks
streamed and resumed lines against two lists from the reference, in the
order of the lord bits it sent, and matches each job report to the oldest
unreported job of its slot.

The reference script reads the companding table from the interface chapter,
so a change of the table reaches the tests without an edit here. Its random
4-bit regions hold every code, negative zero included.

``harq_perf`` gives the record at once, the first line 1200 cycles later, and
no backpressure, with a read latency of 380 to 400 cycles. It measured 792
lines in 792 cycles (1.00 lines per cycle) and fails below 0.95. With the
first line after 600 cycles, the first 512 lines are still arriving and the
rate is 0.80, because the R channel itself carries one line per cycle.

The checker compares every streamed ``m_ld`` line with the sum of the accepted
line and the R data of its address, and every resumed line with the R data
of its resume read, in lord order (``a_ld_resume``). Resume reads must go in
record and burst order from their region or ring slot
(``a_resume_read_order``). ``pud_harq_park_chk`` asserts one reorder buffer
read a cycle, the lord turn of every streamed and resumed line and the
single command port, and covers a full park ring (``c_ring_full``) and the
restart of the combine's read IDs at the split (``c_id_restart``).
``pud_harq_chk`` covers a park (``c_park``) and a resumed block
(``c_resume``), and ``pud_harq_wr_chk`` a write that waits for a pin
(``c_pin_wait``). It also follows every block from its record to its
last B response and asserts that reads go out in block and burst order, that
no read starts while an older block on its ADDR is incomplete, that no AR
overlaps a written burst waiting for its B response, that no AW meets an
open read of its address, and that each AR follows the one before by at least
as many cycles as the earlier burst has beats (``a_ar_spacing``). With the
dependency check of the block table disabled, ``harq_r1`` fails on these
assertions and on the data. With a different AWID for every burst, it fails
on the final memory. For a 4-bit
block the checker expands the half of the R data that the line uses, and
counts reads and bursts in memory lines.

The SymbiYosys proof (``formal/harq``) runs the unit with two IDs, two-line
bursts, a two-block table and blocks of one to three lines against a memory
that returns a tag of each line's address. Every pbit and lord bit is 0, so
this proof covers streamed blocks only. ``formal-harq_park`` runs the same
unit and memory with free park decisions, resumes, resume records and
``urgent_pending``, in the order the scheduler and the front end keep, and
asserts that every streamed line carries its own sequence number and old
line, every resumed line the tag of its own region line, that ``m_ld``
follows the lord bits sent and that no AR reuses an open ID. It is a bounded
proof of depth 16, which covers parked blocks skipped on ``m_ld`` and the
split of the read IDs with its restart. No resumed line reaches ``m_ld``
within that depth: a run that asserted none would ever come found no
counterexample up to step 16, since a resumed line needs the park
write-back, the resume read, its return and the stream, and step 17 alone
took 10 minutes. Resumed lines are therefore left to the tests and
``a_ld_resume``. Records, lines, every AXI ready and
response, ``m_ld_ready`` and ``quiesce`` are free inputs. The proof asserts
that every ``m_ld`` line carries the next input sequence number and the tag of
its own block's line, so no combine is lost, duplicated, reordered or given
another line's old values, and that no AR reuses an open ID. It is a bounded
proof of depth 20 from reset. That depth covers several blocks, both IDs in
rotation and partial bursts. The shortest trace in which a combining block
waits for an older block's write-back on its region hands its first line to
``m_ld`` at step 19, so later lines of such a block are left to the Murphi
models and to the checker in every test. The same check on ``m_ld`` is
the concurrent assertion ``a_ld_order`` in ``pud_harq_chk``. With a reorder
slot freed at its last R beat instead of at its last combine, the proof fails
at step 15. The proof holds HARQ4 low, because its memory tags are 8-bit
values, so the order of 4-bit combines is checked by ``a_ld_order`` in the
tests alone.

One mutant of the combine (the enable of the lower half register) survives
its test and is proved equal to the combine from reset by
``make formal-harq_equiv_M37``. The proof runs the combine and a copy with
the mutant applied at two values a line, with the same free inputs, a block's
fields held from its first line to its last, and every output compared when
it is taken. It passes with the PDR engine in about a minute, and the same
harness fails on a mutant that the tests kill (the upper half select).

Results
-------

==================================================  ====================================================
run                                                 result
==================================================  ====================================================
``make model-harq``                                 the message model passes (2,360 states), the pipeline
                                                    and parking models as the verification chapter gives
``make test-harq_*``, seeds 7 and 1                 all 40 tests pass on each seed (27 from before
                                                    parking, ``harq_random_init`` and the twelve
                                                    parking tests)
``make test-harq_perf``                             792 lines in 792 cycles, 1.00 lines per cycle
``make test-harq4_perf``, seeds 7 and 1             792 lines in 792 cycles, 1.00 lines per cycle
``make test-harq_park_big``, seeds 7 and 1          resume stream 0.602 and 0.605 lines per cycle
``make trace-release``                              on the tree with every unit's preemption work
                                                    merged, all 16 traces (8 tests, both builds)
                                                    equal to the release RTL
``make formal-harq``                                passed to depth 20 in 33 minutes on the shared
                                                    machine (14 minutes of CPU), every pbit 0
``make formal-harq_quiesce``                        passed to depth 20 in 15 minutes, every pbit 0
``make formal-harq_park``                           passed to depth 16 in 95 s
``make formal-harq_equiv_M37``                      proved (PDR) in under a minute
``make synth SYNTH_TOP=pud_harq``                   with ``SYNTH_F=rtl/harq/harq.f``: 38,116 cells,
                                                    253 ps of setup slack at 2.5 ns before buffering
                                                    and 330 ps by the layout estimate
``dv/coverage/run.py --only`` (HARQ benches)        478 of 478 lines and 314 of 314 branches of
                                                    ``rtl/harq``, 10 of 10 cover points, over the 36
                                                    HARQ benches (a partial run, not the coverage
                                                    figure)
``make pnr-harq``                                   67,696 routed cells, 25 macros, setup and hold
                                                    met at WC (+179.7 / +70.1 ps) and BC
                                                    (+1065.9 / +5.2 ps), no DRC violation,
                                                    equivalence proved, netlist test passed on ten
                                                    cases, two of them with parking
==================================================  ====================================================

The models and the proof of M37 were last run before the read issue spacing
and were not repeated for it or for parking. The layout grew from
46,416 to 67,696 routed cells with parking. WC setup slack moves a lot
between layouts of nearly the same RTL: +173 and +221 ps before the AR
address came from registers, +677 ps after it, and +179.7 ps with the write
issue's own copy flags, the last RTL.

Blocks without HARQ4 behaved as in release 1.0 cycle for cycle until the read
issue spacing, which we checked by tracing every output port of the unit in
every cycle of the fourteen 8-bit tests, on seeds 7 and 1. Parking changes
no port of a run without URGENT jobs, as ``make trace-release`` shows. The spacing moves
the AR of a combining block whenever the AR before it was raised fewer cycles
earlier than its burst has beats, and with it the R beats and everything
that waits for them. The data at every port stays as it was.

4-bit level table
-----------------

The seven magnitudes of the 4-bit codes were chosen with the model's BLER
runs. ``make ber-harq`` sends rv 0 and then rv 2 of one block, each QPSK at
E = 1.5 K' with its own noise, stores the first transmission either as 8-bit
values or as 4-bit codes, and decodes the combined buffer through the engine
model. Both storages see the same noise, so the loss of the 4-bit table is a
paired figure. The model chapter gives the settings.

Five candidates ran side by side on the same blocks at BG2 Zc = 52, seed 1
(``make ber-harq BG=2 ZC=52 SEED=1 TABLES="uniform uniform-short two-slope
geometric geometric-1.6" REFINE=4000``), with 1,000 blocks at each point
0.2 dB apart from -1.2 to 0.4 dB and 4,000 more at each point 0.1 dB apart
from -0.5 to 0.4 dB, so 4,000 or 5,000 at the points around the crossings.
The 8-bit decode crosses 10% BLER at -0.392 dB.

=================  ===========================  =====================  ===========  ===============
table              levels                       4-bit at 10% BLER      loss         95% interval
=================  ===========================  =====================  ===========  ===============
uniform            15 30 45 60 75 90 105        0.241 dB               0.633 dB     0.617 to 0.653
uniform-short      3 6 9 12 15 18 21            -0.372 dB              0.019 dB     0.011 to 0.030
two-slope          3 6 9 12 42 72 102           -0.353 dB              0.039 dB     0.029 to 0.053
geometric          2 4 8 15 29 56 110           -0.337 dB              0.055 dB     0.043 to 0.071
geometric-1.6      4 10 18 30 48 76 120         -0.306 dB              0.086 dB     0.069 to 0.107
=================  ===========================  =====================  ===========  ===============

The levels of each family were set beforehand, by a one-off search that is
not kept in the tree, to the set that loses the least mutual information of a
stored LLR at Es/N0 = -0.5 dB, averaged over one to three summed
transmissions at 2 and 4 LSBs per natural unit, with the largest level at 100
or more. The uniform-short set was left free and saturates at 21, and
geometric-1.6 is a plain geometric set with a ratio near 1.6.

We fixed the two-slope table. The uniform-short set loses 0.02 dB less in
this run, but it clips every stored magnitude at 21. A region that holds the
sum of several transmissions would then lose its weight against a new
transmission of up to 127, and a demapper with more LSBs per natural unit
would saturate most of its values. Only two transmissions at one LLR scale
were measured, so that reason is a judgement and not a figure. The uniform
set shows why the small magnitudes need fine steps, since most stored values
at the BLER knee lie below 20.

Loss of the fixed table
~~~~~~~~~~~~~~~~~~~~~~~

The target is a loss of at most 0.25 dB at 10% BLER of the combined decode,
with the whole 95% interval below, at BG1 Zc = 384 and BG2 Zc = 52.

=========================================  =====  ==================================  ===========  ===============
run                                        seed   blocks                              loss         95% interval
=========================================  =====  ==================================  ===========  ===============
``make ber-harq BG=2 ZC=52`` (candidates)  1      4,000 or 5,000 a point near 10%     0.039 dB     0.029 to 0.053
``make ber-harq BG=2 ZC=52 REFINE=2000``   2      2,000 or 3,000 a point near 10%     0.089 dB     0.056 to 0.117
``make ber-harq BG=1 ZC=384 REFINE=0``     1      1,000 a point, 0.1 dB apart         0.057 dB     0.046 to 0.073
``make ber-harq BG=1 ZC=384 REFINE=0``     2      1,000 a point, 0.1 dB apart         0.047 dB     0.038 to 0.059
``make ber-harq BG=1 ZC=384``              1      1,000 a point, 0.05 dB apart        0.062 dB     0.052 to 0.071
=========================================  =====  ==================================  ===========  ===============

At BG1 seed 1 the 8-bit decode crosses 10% BLER at -0.701 dB and the 4-bit
one at -0.643 dB (-0.696 and -0.649 dB at seed 2). The run on a 0.05 dB grid
puts them at -0.700 and -0.638 dB. The curve falls from 43% to 10% and 1.5% BLER over two steps of
0.1 dB there, so the interpolation between points adds a bias that the
bootstrap interval leaves out, as it does for ``make ber``.

The two BG2 seeds give intervals that do not overlap (0.029 to 0.053 and
0.056 to 0.117). At seed 2 the 4-bit curve crosses 10% almost exactly at the
point of -0.3 dB, and the grids of the two runs differ, so the spread between
seeds shows the interpolation bias that each interval leaves out. Both lie
far below the target.
