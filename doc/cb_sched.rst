Code block scheduler
====================

``pud_cb_sched`` sits between the HARQ manager and the decoder engines. It
takes one command (``ecmd``) per code block from the front end, picks an
engine for the block, sends the engine the command and then the block's
lines from the HARQ manager's ``ld`` stream, and finally pulls the decoded
blocks out of the engines in block order onto the ``dec`` stream to CRC and
desegmentation. Blocks of one job may finish out of order on two engines, but
they always leave in the order their commands arrived. The soft packets of
blocks with SOFT leave the same way, in block order, on ``m_axis_soft``.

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

Ports
-----

===========================================  ===  =============================================
port                                         dir  meaning
===========================================  ===  =============================================
``s_ecmd_*``                                 in   block commands, ``PUD_ECMD``
``s_ld_*``                                   in   combined lines of the blocks, in block order
``m_cmd_valid[e]``, ``m_cmd_ready[e]``       out  command to engine e, ``m_cmd_data`` is shared
``m_ld_valid[e]``, ``m_ld_ready[e]``         out  lines to engine e, data and last are shared
``s_dec_*[e]``                               in   decoded beats and header of engine e
``m_dec_*``                                  out  decoded beats in block order
``blk_valid``, ``blk_iters``, ``blk_early``  out  one block retired, early for a syndrome or CRC stop
``blk_deadline``, ``blk_capped``             out  with ``blk_valid``: deadline stop, CAPPED set
``eng_start_eta[e]``                         in   cycles until engine e would start a block handed to it now
``s_soft_*[e]``                              in   soft lines, last and header of engine e
``m_axis_soft_*``                            out  soft output stream, see the interface chapter
``soft_done_valid``, ``soft_done_slot``      out  the job's last soft packet left whole
``soft_sent``                                out  a soft packet left whole, for STAT_SOFT
``quiesce``                                  in   take commands and drop their blocks, cut soft packets
``idle``                                     out  no block queued, routed or unretired, no soft packet due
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
last line, and send two beats. Every block gets its own ITER_LIMIT of 1 to 3. The proof shows that every block retires
within ITER_LIMIT x 2 + 7 cycles of its last line while ``m_dec_ready`` is
high, and that every beat on ``m_dec`` belongs to the oldest unretired block.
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
manager can drain. Blocks already given to an engine finish and retire
normally, and their soft packets are cut or dropped as above. Reset clears
every queue and the output slice, so blocks and soft packets in the engines
at the time of a reset are lost with them. No soft line is taken and no soft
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

With ``+ungoverned`` every block is ungoverned, ``+nosoft`` clears SOFT in
every block, and ``+trace=FILE`` lists every
transfer at the ports and every retirement report. At seed 7, runs with one
and with two engines gave the same lists (4,605 and 4,631 lines), cycle for
cycle, with this design and with the release 1.0 design taken from version
control. This comparison has no make target.

``make formal-cb_sched`` runs both proof runs above in a few minutes, with
ungoverned commands only, and then two more. The third lets any command be
governed and leaves both engines' ``start_eta`` free in every cycle, and
checks the same two properties to a depth of 24 steps (bounded model check,
about a minute). The fourth cuts the bound to 2, so the governed harness must
fail, and it does at step 9.
Property-directed reachability did not settle the governed harness within ten
minutes, so that run is bounded.
