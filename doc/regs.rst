Registers, completion and interrupts
====================================

``pud_regs`` holds the register file of the interface specification, the
ring registers that drive the front end, the completion FIFO, the statistics
counters and the interrupt. It also assembles each job's completion record
from the events that the units send with the job's slot. The register map
itself is given once, in the interface specification, and
``include/pud_regs.h`` repeats it for software.

Register port
-------------

The AXI4-Lite slave serves one read and one write at a time. A write takes
its address and data in either order, or together, and is carried out in the
cycle after both have arrived. The B response follows one cycle later. A read
is answered in the cycle after its address is accepted, with the value that
the register holds in the accepting cycle. While ``rst_n`` is low no
``ready`` is asserted, so an access offered during reset is taken in the
first cycle after it. Protection bits and ``wstrb`` are ignored.

Because the read value is taken in the accepting cycle, a COMP_DATA read
accepted in the cycle that carries out a COMP_POP write returns the record
before the pop, as the interface requires.

TIME
----

TIME is a 32-bit register that adds 1 every cycle, from 0 after reset, and
wraps at 2^32. A write loads it like any other register, at the end of the
cycle that carries the write out, and it counts on from the written value.
In that cycle TIME still holds the old count, so a read accepted in it
returns the old count, and a read accepted in the next cycle returns exactly
the written value. ``time_now`` is the register itself, with no stage
between, so every unit that takes a time stamp, compares a deadline or judges
LATE sees in each cycle the value that a read accepted in that cycle would
return. For example, a write of 0xFFFF_FFFE takes effect in cycle n, TIME
reads the old count in cycle n, 0xFFFF_FFFE in n + 1, 0xFFFF_FFFF in n + 2
and 0 in n + 3.

Ports
-----

===========================================  ===  =================================================
port                                         dir  meaning
===========================================  ===  =================================================
``s_axil_*``                                 in   register port
``enable``, ``quiesce``                      out  CTRL.ENABLE and CTRL.QUIESCE, to every unit
``ring_base``, ``ring_head``, ``ring_tail``  out  ring registers, to the front end
``fetch_issued``                             in   the front end issued a fetch, RING_HEAD advances
``slot_free_valid``, ``slot_free_slot``      out  a completion record was written for that slot
``job_*``                                    in   job report of the front end
``desc_stray``, ``desc_axi_err``             in   stray or error R beat on the descriptor master
``ingest_err_*``                             in   error flags of a job, one-cycle event
``close_valid``, ``close_slot``              in   the ingest closed the job's beats, one-cycle event
``harq_done_*``                              in   HARQ report of a job (slot and flags), one-cycle event
``frame_drop``                               in   one LLR beat dropped outside a job
``harq_stray``, ``harq_axi_err``             in   count (0 to 2) of stray beats, or of R and B error beats, this cycle
``uci_done_valid[i]``, ``uci_done_slot``     in   packet done on UCI instance i (ACK, CSI1, CSI2)
``uci_done_abort[i]``                        in   with ``uci_done_valid[i]``: the quiesce cut or dropped that packet
``tb_valid``, ``tb_slot``, ``tb_status``     in   TB status word of a job
``blk_valid``, ``blk_iters``, ``blk_early``  in   one code block retired
``blk_deadline``, ``blk_capped``             in   that block stopped on the backstop, or had a cap below ITER_LIMIT
``tb_gov``                                   in   governor summary of a job (CAPPED, MIN_CAP, LATE), valid with ``tb_valid``
``job_ring_index``                           in   ring index of the reported job, valid with ``job_valid``
``soft_done_valid``, ``soft_done_slot``      in   the job's last soft packet left whole, one-cycle event
``soft_sent``                                in   one soft packet left whole, one-cycle event
``time_now``                                 out  TIME, to the units that use it
``unit_idle``                                in   idle level of every unit
``park_base``, ``park_blocks``               out  PARK_BASE and PARK_BLOCKS, to the units that park
``job_urgent``, ``job_no_preempt``           in   with ``job_valid``: URGENT served, and served without preemption
``park_valid``, ``park_slot``                in   a code block of that slot's job was parked
``resume_valid``                             in   a parked code block was sent to an engine
``irq``                                      out  interrupt level
===========================================  ===  =================================================

Completion assembly
-------------------

The front end reports every job once its parameters are known, with the slot,
the TAG, PART1, its own error flags and a mask of the parts to wait for
(bit 0 ACK, 1 CSI1, 2 CSI2, 3 TB, 4 HARQ, 5 SOFT). The HARQ part is the HARQ
manager's report of the job, sent when the job's last code block has retired,
that is after the last B response of its write-back. The top level sets bit 4
equal to bit 3, because every job with a TB sends its blocks through the HARQ
manager. The front end sets bit 5 for a job with a TB and SOFT, and the soft
part is the scheduler's report that the job's last soft packet has left
whole.
Every accepted job also waits for the ingest's close of its beats, which we
add as bit 6 of the mask for a report without DESC or DESC_AXI. The close
comes in the cycle after the job's last beat, or last erasure beat, is
committed, together with the job's FRAME and ABORT flags, so even a job
without payload (A = 0 and no UCI) is written only after its beats have been
taken and checked. A rejected job drains its beats without a close and does
not wait. For a job with any payload the close always comes before its other
parts, so it never changes the cycle in which such a record is written.
We keep, per slot, the flags collected so far, the parts that have reported,
the ring index, the TB status word and the governor summary that comes with
it. Error events only OR flags into the slot, so they may
come at any time between the job report and the record.

A slot is in flight from its job report until its record is written. Events
for a slot that is not in flight (before the report, after the record, or in
the cycle the record is written) are dropped, so a late event never reaches
the next job that uses the slot. ``pud_regs_chk`` flags every such event,
park events included.

The front end hands out slots in rotation, so the jobs in flight sit in ring
order from the oldest slot on. The oldest job is written to the FIFO when
every part in its mask has reported and the FIFO has room, in the cycle after
its last part. A rejected job has an empty mask and is written as soon as it
is the oldest, and a job without payload once its close has come. In the
cycle the record is written the slot is cleared and
``slot_free_valid`` gives it back to the front end.

When the oldest job cannot be written, the first complete URGENT job after it
is. We keep a bit per slot for a job reported with ``job_urgent`` and without
``job_no_preempt``, and each cycle pick the first complete one above the
oldest slot, or failing that the first from slot 0. The pick is registered
and checked against the slot table when it is taken, so an URGENT record
enters the FIFO two cycles after its last part, and two URGENT records
written ahead of the oldest leave at least two cycles apart. If the oldest
becomes complete in the cycle a pick is due, the oldest goes first. The slot
of an URGENT record written this way is marked, and when the oldest pointer
reaches a marked slot it steps over it in one cycle and clears the mark. The
front end cannot reuse that slot before then, because it waits for the next
slot in rotation, which is the oldest or behind it. A job served without
preemption waits for the oldest like a job without URGENT. Without URGENT
jobs no pick is ever made, and every record is written in exactly the cycle
it was before.

For example, take jobs A to E in slots 10 to 14, where B, D and E are URGENT
and C was rejected. D and E complete in one cycle, so D is written two cycles
later and E two cycles after D. B completes next and is written. When A
completes it is written, the pointer steps over slot 11, C is written, and
the pointer steps over slots 13 and 14. The FIFO then holds D, E, B, A and C,
and the front end got slots 13, 14, 11, 10 and 12 back in that order.

The record takes its fields as follows.

=============  ===============================================================
field          value
=============  ===============================================================
TAG, PART1     from the job report
error flags    OR of every event of the job, plus ABORT when the TB status has
               ABORT, a UCI done event had ``uci_done_abort``, or the record was
               forced by a quiesce, cut to bits 0 to 4
TB_PRESENT     the TB status arrived
TB_CRC_OK      CRC_OK of the TB status
C to ITER_SUM  from the TB status, 0 without one
RING_INDEX     from the job report
CAPPED, LATE   from the governor summary of the TB status, 0 without one
and MIN_CAP
PREEMPTED      a park event came for the job while it was in flight
NO_PREEMPT     ``job_no_preempt`` of the job report
=============  ===============================================================

Word 3 was always 0 in release 1.0. It now carries the ring index for every
record, the rejected ones and those forced by a quiesce included, so software
can find the descriptor of any record. A job without a TB packet (a UCI-only
job, a part-1 pass or a rejected job) has CAPPED, MIN_CAP and LATE at 0.

The units must report a job's error flags no later than the last part that
the record waits for. The ingest's flags come with its close, which the
record waits for. A UCI unit sends no done event for a class without payload
(mode NONE, or CSI part 2 in a part-1 pass), because that class is not in the
mask and its event could otherwise come after the record. The HARQ manager carries HARQ_AXI
in its own report, so the record of a combining job whose write response
comes back long after the TB packet still has the flag. For example, a job
with C = 1 whose R beat returned SLVERR and whose decode stopped after one
iteration sends its TB status some 400 cycles before the B response of its
write-back. Its record waits for that B response and is written with
HARQ_AXI.

Statistics
----------

Every counter is 32 bits and saturates at 2^32 - 1. Each adds the number of
its events in a cycle, so two sources in one cycle both count. A STAT_CLEAR
write zeroes every counter and wins over any increment of the same cycle. Each
counter shows its events one cycle later than the event itself, because the
increment is registered ahead of the 32-bit adder.

===============  ==================================================
counter          adds
===============  ==================================================
STAT_JOBS        1 per record written
STAT_BLOCKS      1 per ``blk_valid``
STAT_CRC_FAIL    1 per record with TB_PRESENT and CRC_OK clear
STAT_ITERS       ``blk_iters`` per ``blk_valid``
STAT_EARLY_STOP  1 per ``blk_valid`` with ``blk_early``
STAT_FRAME_ERR   1 per record with FRAME, plus 1 per ``frame_drop``
STAT_DESC_ERR    1 per record with DESC
STAT_AXI_ERR     ``desc_axi_err`` plus ``harq_axi_err``, one per R beat or B response with an error
STAT_STRAY       ``desc_stray`` plus ``harq_stray``
STAT_LATE        1 per record with LATE
STAT_CAPPED      1 per ``blk_valid`` with ``blk_capped``
STAT_DL_STOP     1 per ``blk_valid`` with ``blk_deadline``
STAT_SOFT        1 per ``soft_sent``, a soft packet whose last beat left without ABORT
STAT_PREEMPT     1 per ``park_valid`` that is the first of a job in flight
STAT_PARKED      1 per ``park_valid``
STAT_RESUMED     1 per ``resume_valid``
===============  ==================================================

STAT_LATE counts at the record, not at ``tb_valid``, like STAT_CRC_FAIL, so
a LATE summary for a slot with no job in flight is dropped with the rest of
that event and never counts. The count therefore rises when the job's record
enters the FIFO, which for a job with a TB can be long after the status beat,
because the record also waits for the HARQ write responses.

STAT_PREEMPT uses the job's PREEMPTED bit, so a job counts once however many
of its blocks park, and a park event for a slot with no job in flight counts
as a parked block but not as a preempted job. After a run that ends without a
quiesce, STAT_PARKED equals STAT_RESUMED, and each job counted in
STAT_PREEMPT gets a record with PREEMPTED.

Interrupts and status
---------------------

IRQ_STATUS bits are set by their events and cleared by writing 1. The new
value is ``(old AND NOT cleared) OR events``, so an event in the cycle of a
clearing write keeps its bit set. ``irq`` is the OR of IRQ_STATUS AND
IRQ_ENABLE.

==========  =======================================
bit         event
==========  =======================================
COMPLETION  a record is written
ERROR       a record with any error flag is written
STRAY       a stray beat on either master
QUIESCED    STATUS.QUIESCED rises
==========  =======================================

Jobs in flight counts fetches issued minus records written. STATUS.IDLE is
set when every ``unit_idle`` bit is set and no job is in flight, and
STATUS.QUIESCED when IDLE and CTRL.QUIESCE are both set.

Quiesce
-------

``quiesce`` follows CTRL.QUIESCE. Each unit finishes or aborts its work and
raises its idle level. Once every unit is idle while QUIESCE is set, the
jobs still in flight are written one per cycle, each with ABORT added when
some of its parts never reported. The jobs in flight then drop to 0, IDLE
rises with QUIESCED, and the QUIESCED interrupt is set. While the FIFO is
full the forced records wait like any other, so software must keep popping
to finish a quiesce.

Jobs whose blocks were parked never get a TB status or a HARQ report once
the units drop their parked blocks under quiesce, so they are among the jobs
written here, with ABORT and PREEMPTED. An URGENT job that completed ahead of
them has its record already, and its marked slot is stepped over, so the
forced records follow in ring order after it. A complete URGENT job whose
record is still due, for example because the FIFO was full, goes ahead of
an incomplete oldest job here as well. The force only enables the write of
the oldest job and never selects a record, which keeps the idle levels of
the units off the record mux.

The completion FIFO (``pud_regs_fifo``) has the ports and timing of the
common FIFO, and like it does not gate its entries with the write. The entry at
the write pointer loads the chosen record in every cycle that the FIFO has
room, and a write only steps the pointer and the level. Because the force
arrives late in the cycle, it then drives a few pointer bits instead of the
enables of 2,048 record bits.

The park ring registers PARK_BASE_LO, PARK_BASE_HI and PARK_BLOCKS take
writes only while IDLE is set, and ignore them otherwise with an OKAY
response. A write while fetching is enabled is taken as long as no job is in
flight. A parked block is read back from the ring at resume, so the ring must
not move while any job could have parked.

The ring registers RING_BASE_LO, RING_BASE_HI and RING_SIZE take writes only
while ENABLE is clear and IDLE is set. A RING_SIZE write clears RING_HEAD
and RING_TAIL, so the ring starts empty at 0 whatever tail the old ring left.

Verification
------------

``make test-regs`` reads every register after reset, including holes, takes a
read offered during reset in the first cycle after it, and checks the write
locks of the ring registers, the RING_TAIL range check, the RING_HEAD wrap,
RING_HEAD and RING_TAIL after a RING_SIZE write and a RING_BASE_LO write, and
that ENABLE set again after a clear keeps both indices. Writes to every
read-only register, to holes and to unaligned offsets, with records in the
FIFO, must leave every register as it was, and write-only, unmapped and
unaligned offsets must read as 0. It drives job reports and events out of order to check ring-order
completion, the record fields, every error source, the FIFO at 16 records
with a record entering while one is popped, a COMP_DATA read in the cycle of
a pop, a pop of an empty FIFO, a record that waits for a HARQ report arriving after
its TB status, events for a slot with no job in flight that must not reach
the job reported in that slot next, RW1C against a same-cycle event, saturation,
STAT_CLEAR against a same-cycle increment, a quiesce that forces two records
with ABORT, and a reset in the middle of a write. For TIME it keeps its own
count from reset and from its own writes and checks ``time_now`` against it
in every cycle, and checks reads after reset, after a reset in traffic, after
a write, in the cycle a write takes effect (the old count), in the cycle after
it (the written value) and across the wrap at 2^32, and that writes to other
offsets, 0x035 included, leave TIME counting. Every record's word 3 is checked
against the ring index of its job report, and jobs with a TB whose governor
summary has LATE or not, a rejected job and a job without a TB check CAPPED,
MIN_CAP and LATE. STAT_LATE, STAT_CAPPED and STAT_DL_STOP are checked against
records and retired blocks, with ``blk_capped`` and ``blk_deadline`` also
raised without ``blk_valid``, a LATE summary for a slot with no job in flight,
saturation of STAT_CAPPED from a preset, and STAT_CLEAR in the cycle in which
a LATE record is written and a block retires with both flags. A job with SOFT must wait for its soft
report after its TB status and HARQ report, a soft report for a slot with no
job in flight must complete nothing, and STAT_SOFT is checked with two
packets in consecutive cycles, against STAT_CLEAR in the cycle of a packet
and at saturation. Unless a case drives it itself, the bench sends the
ingest's close of every accepted job in the cycle after its report. A job
without payload must then wait for its close and take FRAME from it into its
record and STAT_FRAME_ERR, a rejected job behind it must not wait, a UCI job
must wait for its close as well as its done event, and a done event with
``uci_done_abort`` on each of the three classes must give its job ABORT while
done events without it give none.

For preemption it reads the park ring registers after the first reset and
after a later one that follows writes to them, writes them with reserved bits set, checks ``park_base``
and ``park_blocks``, and checks that writes are ignored while a fetch is
outstanding or a job is in flight and taken while fetching is enabled with
nothing in flight. Park events for two jobs, two in one job in consecutive
cycles, one meeting a resume, and one for a slot with no job in flight must
give STAT_PARKED, STAT_PREEMPT, STAT_RESUMED and PREEMPTED as above, the three
counters saturate from a preset, and STAT_CLEAR in the cycle of a first park
and a resume leaves them at 0 while the job keeps PREEMPTED. The record order
cases are an URGENT job ahead of the oldest (two cycles after its last part,
the oldest one cycle after its own), two URGENT jobs complete in one cycle
with a third after them and a complete job without URGENT that must wait, an
URGENT job ahead of a job served without preemption, NO_PREEMPT with and
without ``job_urgent``, an URGENT job waiting while the FIFO is full and
entering on a pop with the oldest still in flight, slots reused after being
freed out of order, the oldest completing one cycle after an URGENT job,
complete URGENT jobs on both sides of the slot wrap, an URGENT oldest job with
another URGENT job behind an incomplete one, a quiesce that forces ABORT
records for two parked jobs and an incomplete URGENT job after an URGENT job
already written, and a quiesce with the FIFO full in which a complete URGENT
job must still go ahead of the forced oldest job. Every record's slot and cycle is logged and checked.

The test ends with a random run from reset: 400 jobs reported in slot
rotation, about a third of them URGENT and an eighth served without
preemption, with random part masks, parts, HARQ_AXI and DESC_AXI flags, closes with
and without FRAME, UCI done events with abort, park and resume events, and a reader that reads and pops records at its own pace,
so the FIFO is often full. Ten more jobs then get few parts and many park
events, and a quiesce forces their records. The bench's own model takes the
reports and events as they reach the register file and checks every record
written: a job without URGENT only as the oldest, every part in unless
forced, and all four words. It also fails a run in which a complete job that
may be written (the oldest, or an URGENT one) waits 8 cycles with room in the
FIFO while no record is written, and it checks STAT_JOBS, STAT_PARKED,
STAT_RESUMED and STAT_PREEMPT at the end. At seed 7 the run writes 410
records, 35 of them ahead of an older job and 7 forced by the quiesce, with
the FIFO full for 6,669 cycles (``make test-regs``).

``pud_regs_chk`` checks the AXI4-Lite response rules, the interrupt level
and the FIFO bound. From the job reports and events alone it checks that a
record is written only for a job in flight, that it waits for every part of
its job, and for an accepted job its close, unless a quiesce forces it, and
that no job without URGENT (or served without preemption) is written while an
older job is in flight. It covers an
out-of-order record and a NO_PREEMPT record.

``make test-regs_top`` runs the whole ``pud_top`` on a rejected descriptor and
a 5-bit HARQ-ACK job, and checks both completion records, the statistics,
the HARQ-ACK packet and a quiesce with nothing in flight. It also writes the
park ring registers through the top and checks that they reach the units,
and that a run without URGENT parks nothing (STAT_PREEMPT, STAT_PARKED and
STAT_RESUMED at 0) and sends every TB beat on TID 0.
``make test-regs_top_ulsch`` adds three UL-SCH jobs whose LLRs are all strong
zeros, so the all-zero transport block must decode with a passing CRC: one
block at BG2 with Zc = 20, then two blocks at BG1 with Zc = 208, first as a
new transmission and then combining at rv 2 against HARQ reads that return
zeros. The combining job gets one SLVERR read beat and write responses 3000
cycles late, so its TB packet leaves well before its HARQ report. Its record
must come after the last write response and carry HARQ_AXI, and STAT_AXI_ERR
must read 1. The test checks the TB packets, their status words, the
completion records and STAT_BLOCKS.
