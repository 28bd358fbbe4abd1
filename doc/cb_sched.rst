Code block scheduler
====================

``pud_cb_sched`` sits between the HARQ manager and the decoder engines. It
takes one command (``ecmd``) per code block from the front end, picks an
engine for the block, sends the engine the command and then the block's
lines from the HARQ manager's ``ld`` stream, and finally pulls the decoded
blocks out of the engines onto the ``dec`` stream to CRC and desegmentation.
Blocks of one job may finish out of order on two engines, but they always
leave in the order they were sent to the engines. The soft packets of blocks
with SOFT leave the same way, on ``m_axis_soft``.

Without URGENT jobs the order sent is the order the commands arrived. With
them, ``pud_cb_decide`` parks blocks of earlier jobs and sends them again
later from a second command input, as the preemption chapter describes. Its
part is under Preemption below.

Engine choice
-------------

A block is given to an engine once that engine has taken every line of its
earlier blocks and its command queue has room. Among such engines we take the
one with fewer blocks in flight (assigned and not yet retired), and on a tie
the lower index. With one engine this simply serializes blocks. An engine
that already holds a decoded block in its output buffer can still take the
next command and lines, because the engine queues two commands and fills its
channel buffer while it decodes.

A governed block (GOV set in its command) is placed by when it will start
instead. Each engine reports ``start_eta``, the cycles until it would start
the APP load of a block handed to it now, and we give the block to the engine
with command room that reports the smallest value, then to the one with fewer
blocks in flight, then to the lower index. Engines without command room are
not considered, because a block cannot be handed to them now. If the chosen
engine still owes lines of its earlier block, the block waits for those lines
rather than going to another engine, since lines reach the engines in block
order whichever engine takes the block, and so the wait costs the block
nothing. A governed block's own lines still come after every line queued
before it, so the queues add the same delay on either engine and do not
change the choice.

For example, on the large build engine 0 decodes a long ungoverned block
while engine 1 holds a decoded block that waits behind it for retirement.
Both have one block in flight, so the release 1.0 rule picks engine 0, where
the next block would wait thousands of cycles. A governed block goes to
engine 1, whose ``start_eta`` is near zero. With one engine both rules give
the same engine at the same cycle.

The choice is recorded twice. A route queue (4 entries) tells the line path
which engine the next block's lines go to, and a retire queue
(``RETIRE_DEPTH``, 8) holds the engine of every block not yet retired, in
block order. A command is held back while either queue is full.

Lines and retirement
--------------------

Lines pass straight through. ``s_ld_ready`` follows the ready of the engine at
the head of the route queue, and the route entry is popped on the block's last
line. Lines that arrive before their block has an engine wait.

The head of the retire queue selects the engine whose ``dec`` beats are
passed on, through a skid buffer, to ``m_dec``. The other engine keeps its
finished block in its output buffer until it becomes the head. On the last
beat of a block the entry is popped and ``blk_valid`` reports the block's
ITERS and the stop reason to the statistics: ``blk_early`` for a syndrome or
CRC stop, and ``blk_deadline`` with ``blk_valid`` for a deadline stop, which
is not an early stop. ``blk_capped`` comes with ``blk_valid`` when the header
has CAPPED set. The decoded header, which carries STOP, CAP, CAPPED, ``t``
and DURATION from the engine, passes through unchanged.

Soft packets
------------

Each engine sends one soft packet for every block whose command has SOFT,
in its own block order. We put the engine of every block with SOFT into a
soft order queue (``SOFT_DEPTH``, 16) when we hand the block out, and the
head of that queue selects the engine whose soft lines go on to the soft
output (``pud_soft_out``). The entry is popped on the packet's last line.
This is the retire queue's scheme again, but the two queues never wait for
each other, so a held ``m_axis_soft`` holds no block's retirement and a held
``m_dec`` holds no soft packet. A block with SOFT waits for room in the soft
order queue before it goes to an engine, which in practice never happens,
because blocks not yet retired (8) plus one packet per engine's soft buffer
stay below 16. A block without SOFT never looks at the queue, so a job
without SOFT is handed out, routed and retired exactly as before, cycle for
cycle.

For example, on the large build blocks 0, 1 and 2 of a job with SOFT go to
engines 0, 1 and 0. Engine 1 finishes block 1 first and its packet waits,
because the queue's head is engine 0. Engine 0's packet of block 0 leaves,
then engine 1's of block 1, then engine 0's of block 2, whatever the order
in which the engines finished them.

``pud_soft_out`` passes the lines through a register slice with a skid entry
(``pud_skid``), so ``m_axis_soft`` comes from registers and ``tready`` reaches
no ``tvalid`` in the same cycle. ``tuser`` takes TAG, CB and LAST_CB from the
header on every beat. Under ``quiesce`` an open packet (one whose first line
has entered the slice and whose last has not) ends with its next line, which
goes out with ``tlast`` and ABORT, and the rest of it is taken and dropped.
Packets that have not started are taken and dropped whole, so every engine's
soft buffer drains. The lines already in the slice, at most 2, leave first.

Two reports go to the register file, each one cycle after the beat that
causes it. ``soft_done_valid`` with ``soft_done_slot`` comes when the last
beat of a packet with LAST_CB leaves whole, which is the job's soft part of
the completion record. ``soft_sent`` comes for every packet whose last beat
leaves without ABORT, for STAT_SOFT. A cut or dropped packet reports
nothing, so the record of its job is forced with ABORT at the end of the
quiesce.

Preemption
----------

``pud_cb_decide`` stands between the two command inputs and the engine
choice. It decides each block of ``ecmd`` once, parks or streams it, and
offers one command at a time to the engine choice above: the head of
``ecmd`` if it streams, and otherwise the head of ``rcmd``, the resumed
blocks that the front end sends again in park order.

Park decisions
~~~~~~~~~~~~~~

A block of a job without URGENT parks while an URGENT job has been announced
and not all of its blocks have been taken, or while a parked block has not yet
been sent to an engine. Blocks of URGENT jobs never park. We keep three
counts for this.

====================  ===================================================  ====================================================
count                 up by one                                            down by one
====================  ===================================================  ====================================================
URGENT jobs           ``urgent_valid``                                     an URGENT block with LAST_CB is taken from ``ecmd``
parked blocks         a block parks                                        a resumed block goes to an engine
park ring slots       a HARQ4 block parks                                  a resumed HARQ4 block goes to an engine
====================  ===================================================  ====================================================

A HARQ4 block that must park waits at the head of ``ecmd`` while the slot
count is at least PARK_BLOCKS. It is not decided while it waits, so when the
other two counts fall to zero first it streams instead. The rules read the
counts as they were before the clock edge, so ``urgent_valid`` affects the
block at the head from the next cycle on.

The head is decided in the first cycle in which the rules allow it and the
previous decision bits have been taken. A block that parks pushes a pbit of 1
and is taken in that cycle, with no engine involved. A block that streams
pushes a pbit of 0 and a lord bit of 0, and it is taken only when an engine
takes it, which can be in the same cycle. From then on it stays decided, even
if an URGENT job is announced while it waits for an engine. Each bit leaves
through a one-entry buffer that passes it on in the cycle it is pushed and
holds it while the HARQ manager is not ready, so a new decision waits only
while a bit is held.

We decide at the head instead of taking commands early into a deeper queue,
because a command taken before an engine takes it lets the front end push its
next job earlier, and that moves the HARQ prefetch and the job records of the
ingest. The front end's push waits on the ``ecmd`` queue alone in the random
job mixes (for 10,454 cycles of ``make test-top_random_s1``, seen with a
temporary monitor), so a run without URGENT would not keep its port timing.
Deciding at the head keeps ``s_ecmd_ready`` exactly as it was: with nothing
parked and no URGENT job, every head streams and the decision adds no
condition as long as the HARQ manager takes the bits when they are offered.
The HARQ manager can rely on seeing a block's pbit no later than the first
cycle in which its command is at the head of ``ecmd``. Within a job that is
at most one cycle after the previous block's command went to an engine.

Resumed blocks and dispatch order
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A streaming head goes first. A resumed command is offered only while no head
of ``ecmd`` streams, whether it was decided earlier or streams by the rules
in this cycle, and while the lord buffer is empty. A head that must park, or
a HARQ4 head that waits for a slot, does not hold resumed blocks back, which
is what frees the slot it waits for. While the HARQ manager raises
``resume_hold``, no resumed command is offered, unless the head is a HARQ4
block waiting for a slot. The hold means that a block whose pbit has not
come may sit on the resume read IDs, so it must be decided before the next
resume (the preemption chapter gives the case). Resumed blocks are then given an engine,
routed and retired like any other, and push a lord bit of 1 in the cycle an
engine takes them.

The dispatcher judges both candidates in every cycle from their own fields
(GOV, SOFT and the engine each would get), and the offer only picks one of
the two results at the end. The offer carries the reset, which arrives late,
and the wide command mux that it selects drives only ``m_cmd_data``
and the queue entries, not the dispatch decision or ``s_ecmd_ready``.

Lord bits of streaming blocks are pushed at their decision and those of
resumed blocks at dispatch. Because a decided head always goes to an engine
before any resumed block, the lord bits come in the order the blocks go to
the engines, which is the order of the route queue, so the HARQ manager's
lines always reach the engine that holds their command.

For example, long job L has 16 blocks and URGENT job U two. Blocks L0 and L1
have gone to the engines and L2 is decided and waits for an engine when
``urgent_valid`` comes. L3 to L15 then park one a cycle, and U0 and U1 stream.
If an engine frees while L's later blocks are still parking, the resumed L3
may go first, because no URGENT block is ready yet. Otherwise U0 and U1 go
next and L3 to L15 follow in order, and the blocks retire in that same order.

The retire queue keeps URGENT beside the engine of each block, and every
``m_dec`` beat carries it as ``m_dec_tid``. The front end clears URGENT in
the commands of a job that it serves without preemption, so such a job is
handled like any other here and leaves on TID 0.

``park_valid`` with ``park_slot`` and ``park_cb`` comes one cycle after a
block parks, and ``resume_valid`` one cycle after a resumed block goes to an
engine. ``urgent_pending`` is high exactly while the URGENT count is above 0,
from a register of its own that changes with the count, so the HARQ manager
can split its read IDs from the moment an URGENT job is counted. Without
URGENT jobs it stays low.

Ports
-----

===========================================  ===  =============================================
port                                         dir  meaning
===========================================  ===  =============================================
``s_ecmd_*``                                 in   block commands, ``PUD_XCMD``, in ring order
``s_rcmd_*``                                 in   commands of parked blocks, ``PUD_XCMD``, in park order
``s_ld_*``                                   in   combined lines of the blocks, in lord order
``m_cmd_valid[e]``, ``m_cmd_ready[e]``       out  command to engine e, ``m_cmd_data`` is shared
``m_ld_valid[e]``, ``m_ld_ready[e]``         out  lines to engine e, data and last are shared
``s_dec_*[e]``                               in   decoded beats and header of engine e
``m_dec_*``                                  out  decoded beats in the order sent
``m_dec_tid``                                out  with ``m_dec_*``: the block's job is URGENT
``urgent_valid``                             in   an URGENT job with code blocks was announced
``park_blocks``                              in   PARK_BLOCKS, slots of the park ring
``m_pbit_*``                                 out  one bit per ``ecmd`` block in ring order, 1 parks
``m_lord_*``                                 out  one bit per block on ``s_ld``, 1 for a resumed block
``park_valid``, ``park_slot``, ``park_cb``   out  a block parked, one cycle later
``resume_valid``                             out  a resumed block went to an engine, one cycle later
``urgent_pending``                           out  level, the URGENT count is above 0
``resume_hold``                              in   level, send no resumed block unless the head waits for the ring
``blk_valid``, ``blk_iters``, ``blk_early``  out  one block retired, early for a syndrome or CRC stop
``blk_deadline``, ``blk_capped``             out  with ``blk_valid``: deadline stop, CAPPED set
``eng_start_eta[e]``                         in   cycles until engine e would start a block handed to it now
``s_soft_*[e]``                              in   soft lines, last and header of engine e
``m_axis_soft_*``                            out  soft output stream, see the interface chapter
``soft_done_valid``, ``soft_done_slot``      out  the job's last soft packet left whole
``soft_sent``                                out  a soft packet left whole, for STAT_SOFT
``quiesce``                                  in   take commands and drop their blocks, cut soft packets
``idle``                                     out  no block queued, routed or unretired, no soft packet or decision bit due
===========================================  ===  =============================================

Iteration budget and bound
--------------------------

Each engine stops a block at its ITER_LIMIT, which the command carries. The
scheduler adds only queueing, and because the oldest unretired block never
waits for a younger one, its time from its last line to its last ``dec`` beat
is the engine's decode time plus a fixed scheduler bound, not counting cycles
in which ``m_dec_ready`` holds the output.

We prove this with two abstract engines that take a block, accept its lines
with any stalls, decide at any cycle up to ITER_LIMIT x 2 cycles after the
last line, and send two beats. Every block gets its own ITER_LIMIT of 1 to 3,
and blocks are named by the order in which the engines take them. The proof
shows that every block retires within ITER_LIMIT x 2 + 7 cycles of its last
line while ``m_dec_ready`` is high, and that every beat on ``m_dec`` belongs
to the oldest block not yet retired in the order sent.
It runs by property-directed reachability (``make formal``), so it is not
bounded in depth. A second run cuts the bound to 2 and must find a
counterexample within 20 steps, which shows that the properties are not
vacuous.

The bound checker ``pud_cb_sched_chk`` asserts the same two properties in
simulation for the real engine. There a block's clock starts at the later of
its last line and the cycle it becomes the oldest unretired block, because
the real engine takes a block's lines while its previous block decodes, and a
decoded block may wait behind an older one with a higher ITER_LIMIT. The clock
of a block with SOFT also stops while an older soft packet is still owed,
because its engine may then hold the decoded block until its soft buffer has
drained, at the pace of ``m_axis_soft``. A block without SOFT keeps the
bound as before. The
decode bound is
``ITER_LIMIT x 328 + 196`` cycles from the engine chapter, plus the 7 cycles
of the scheduler and one cycle for each of the block's ``ceil(K' / 64)``
output beats.

Quiesce and reset
-----------------

While ``quiesce`` is high no block goes to an engine. Commands are still
taken and their lines are accepted and dropped, so the front end and the HARQ
manager can drain. Nothing parks: every ``ecmd`` command gets a pbit of 0 and
a lord bit of 0 (unless it was decided before the quiesce) and is dropped
with its lines. ``rcmd`` commands are dropped without a lord bit, so their
lines never come. Blocks already given to an engine finish and retire
normally, and their soft packets are cut or dropped as above. Reset clears
every queue, count and the output slice, so blocks and soft packets in the
engines at the time of a reset are lost with them, and so are the parked
blocks. The counts are cleared only by reset, which must follow a quiesce
anyway. No soft line is taken and no soft
beat offered while ``rst_n`` is low.

Verification
------------

``make test-cb_sched_e1`` and ``make test-cb_sched_e2`` run 400 blocks through
the scheduler with one and two behavioural engines. The engines decode for a
random time that grows with ITER_LIMIT, so blocks often finish out of order,
and the test counts those cycles to make sure they happen. About half of the
blocks are governed. Each engine draws a block's decode time when it takes
the command and reports ``start_eta`` as the sum of what it still has to
decode, and the testbench checks every dispatch against the rules above from
the values before the clock edge. On two engines it also requires that some
governed blocks went elsewhere than the release 1.0 rule would have sent them
(30 to 39 of about 150 at seeds 1, 2, 3 and 7).

Sources and the output stall at random, a reset hits in the middle of the
traffic with the sources offering in the first cycle after it, and a final
quiesce phase checks that commands and lines are taken and dropped. Every
beat and its whole header are compared with the block they belong to, and
the block statistics with their sum. Each block's stop reason and CAPPED flag
come from spare command bits, so every retirement report is checked against
its own block.

On two engines a directed case of design review row L1 runs before the
quiesce phase. An ungoverned block of 6,000 cycles goes to engine 0, a
governed block must then take the free engine 1, a second governed block
arriving while both engines hold one block must also go to engine 1, and a
last ungoverned block must keep the release 1.0 choice of engine 0.

Half of the blocks have SOFT, and each engine stand-in sends a packet of 1
to 7 lines for each of them from a soft buffer of one packet, with random
gaps, and cannot finish its next block with SOFT while that buffer is full.
Every beat on ``m_axis_soft`` is compared with the packet of the next block
with SOFT in block order (data, TAG, CB, LAST_CB and ``tlast``), and
``soft_done_valid`` and ``soft_sent`` with the packets that left. The soft
stream is held not ready for up to 2,000 cycles at a time, and the test
requires that blocks retire on ``m_dec`` while it is held. A directed case
then sends eight blocks with SOFT and raises ``quiesce`` after the first beat
of the second packet has left. Exactly one packet must close with ABORT,
nothing may follow it, the whole packets must be counted and the engines'
soft buffers must drain. The checker ``pud_soft_order_chk`` compares every
soft line inside the scheduler with the soft order queue, and
``pud_soft_out_chk`` checks the handshake of ``m_axis_soft``, reset, ABORT
only on a closing beat and under quiesce, and TAG, CB and LAST_CB constant
over a packet.

``make test-cb_sched_preempt_e1`` and ``_e2`` run the same bench with
``+preempt``. One job in five is URGENT and one in three HARQ4 (a job ends at
LAST_CB), and ``urgent_valid`` comes up to eight blocks ahead of each URGENT
job's first block, never after that block is offered. A HARQ manager
stand-in pairs each pbit with the next ``ecmd`` block in ring order and sends
the lines of the blocks in lord order. A front end stand-in re-issues the
parked commands in park order after random delays. The park ring has two
slots, and the pbit and lord streams are ready 70% of the time. The stand-in
raises ``resume_hold`` in runs of up to 60 cycles, about 30% of the time,
and the testbench fails a resume sent under the hold other than at a ring
wait, and a run in which no resume was held or none passed a hold at a
ring wait. The
testbench keeps its own three counts and checks, from the values before each
edge, every pbit offered (that it comes exactly when the rules and the held
bits allow, and whether it parks), every lord bit, which command each
dispatch takes, the park and resume events, and the TID of every beat, and
it requires that blocks retire in the order sent. It fails if nothing parked,
resumed, waited for the park ring or was held by the decision streams.

Four directed cases follow in that mode. In review case P1, job L of 16
blocks and URGENT job U of two are sent, and ``urgent_valid`` comes once two
of L's commands have gone to the engines. At most four blocks of L may
stream, U must go ahead of at least 10 of L's blocks, and L's blocks keep
their order. A HARQ4 job of six blocks then runs behind a park ring of one
slot with U announced first, and the order must be L0 to L4, U, L5. A reset
hits while blocks are parked, with the sources offering in the first cycle
after it, and the next four blocks must stream. Last, a quiesce comes while
blocks are parked: nothing more parks, the resumed commands are dropped,
every block gets its pbit, every streaming block's lines are taken and the
scheduler goes idle. The checker ``pud_cb_decide_chk`` holds the handshake
rules of both bit streams and the count and event invariants, with cover
points for a park, a resume and a HARQ4 block waiting for a park slot.

With ``+ungoverned`` every block is ungoverned, ``+nosoft`` clears SOFT in
every block, and ``+trace=FILE`` lists every
transfer at the ports and every retirement report. At seed 7, runs with one
and with two engines gave the same lists (4,605 and 4,631 lines), cycle for
cycle, with the scheduler of soft outputs and with the release 1.0 design
taken from version control. With preemption in, the bench without
``+preempt`` gave the same lists with this design and with the scheduler
before it, at seeds 7 and 1 on one and two engines, at seed 3 with
``+ungoverned`` on two and with ``+nosoft`` on one (4,561 to 5,392 lines).
This comparison has no make target.

``make formal-cb_sched`` runs both proof runs above in a few minutes, with
ungoverned commands only, and then four more. The third lets any command be
governed and leaves both engines' ``start_eta`` free in every cycle, and
checks the same two properties to a depth of 24 steps (bounded model check,
about a minute). The fourth cuts the bound to 2, so the governed harness must
fail, and it does at step 9.
Property-directed reachability did not settle the governed harness within ten
minutes, so that run is bounded. The fifth leaves everything of preemption
free in every cycle: URGENT, HARQ4 and LAST_CB of each command,
``urgent_valid``, resumed commands with their own ITER_LIMIT and HARQ4,
PARK_BLOCKS from 0 to 3 and the ready of both decision streams. It proves
the same two properties by property-directed reachability, so blocks retire
in the order sent whatever parks and resumes, and a resumed block keeps the
same bound. It took 229 to 533 s here on a loaded machine. The sixth cuts
its bound to 2 and fails at step 9. ``quiesce`` is low in every run.
