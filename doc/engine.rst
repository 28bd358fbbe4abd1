LDPC engine and shift network
=============================

The engine (``pud_ldpc_engine``) decodes one LDPC code block at a time with
offset min-sum in layers, one circulant per cycle. A block goes through four
phases. Its channel values arrive over ``ld`` into the engine's own channel
buffer, they are loaded into the APP memory at one column per cycle, the
layers run back to back for up to ITER_LIMIT iterations, and the decoded bits
wait in an output buffer until ``dec`` takes them. The channel buffer fills
while the previous block decodes, and the output buffer drains while the next
block decodes, so only the load phase sits between two decodes.

Every decision of the engine is fixed by its inputs. Once a decode starts it
never stalls, so the cycle of every read and write, and with it every stale
read, follows from the schedule alone. This chapter gives the rules that a
bit-exact model needs.

Ports
-----

=======================  ===  ====================  ==============================================
port                     dir  width                 meaning
=======================  ===  ====================  ==============================================
``clk``, ``rst_n``       in   1                     clock, synchronous active-low reset
``s_cmd_valid/ready``    i/o  1                     block command handshake
``s_cmd_data``           in   ``PUD_ECMD_W``        block command
``s_ld_valid/ready``     i/o  1                     channel line handshake
``s_ld_data``            in   256                   32 values of the non-filler circular buffer
``s_ld_last``            in   1                     last line of the block
``m_dec_valid/ready``    o/i  1                     decoded beat handshake
``m_dec_data``           out  64                    decoded bits
``m_dec_last``           out  1                     last beat of the block
``m_dec_hdr``            out  ``PUD_DHDR_W``        block header, stable over the block's beats
``m_soft_valid/ready``   o/i  1                     soft line handshake
``m_soft_data``          out  256                   32 soft values
``m_soft_last``          out  1                     last line of the block's soft packet
``m_soft_hdr``           out  ``PUD_SHDR_W``        soft packet header, stable over the packet
``quiesce``              in   1                     take no new command
``idle``                 out  1                     no block held anywhere in the engine
``stat_valid``           out  1                     one-cycle pulse when a block's decode ends
``stat_iters``           out  ``PUD_ITER_W``        iterations of that block
``stat_cycles``          out  16                    cycles from the end of its load to its decision
``time_now``             in   ``PUD_TIME_W``        TIME as the register file shows it in this cycle
``start_eta``            out  ``PUD_ETA_W``         cycles until a block handed over now would start its load
=======================  ===  ====================  ==============================================

The parameter ``Z_LANES`` (384) sets the lanes. A smaller value serves proofs
and unit tests and then limits Zc to ``Z_LANES``.

The command of a block must be sent before or together with the block's first
``ld`` line. Commands queue two deep. The engine takes the lines of a block
only while the channel buffer is free, and it holds ``s_ld_ready`` low
otherwise. While ``quiesce`` is high, ``s_cmd_ready`` stays low. Blocks
already accepted finish and leave on ``dec``, after which ``idle`` is
asserted.

The engine uses these command fields: BG, ILS, ZC, KP (K'), F, NF_LEN, ROWS,
ITER_LIMIT, OFFSET, ES_SYN, ES_CRC, CRC_SEL and C, for the governor GOV,
CB, MIN_ITER, DEADLINE and T_ITER, and SOFT. SLOT, CB, C, KP, CRC_SEL, A, TAG, GOV, CBS
and DEADLINE are copied into the header. ROWS must be at least 4 and
ITER_LIMIT at least 1, and a governed block needs MIN_ITER from 1 to
ITER_LIMIT and the T_ITER of its graph and row count.

Numbers and widths
------------------

==================  ======  ===============================================
quantity            bits    range
==================  ======  ===============================================
channel value       8       -128 to 127, two's complement, taken as is
APP value           10      -511 to 511, saturated
check message       8       sign and 7-bit magnitude, -127 to 127
message difference  9       -254 to 254
offset              4       0 to 15, in message LSBs
==================  ======  ===============================================

In this chapter ``Kb`` is 22 for BG1 and 10 for BG2 (also when the front end
picked a smaller Kb for Zc), ``K = Kb Zc``, and ``N_col`` is 68 for BG1 and 52
for BG2. Column ``c`` holds code bits ``c Zc`` to ``c Zc + Zc - 1``, and lane
``l`` of it holds code bit ``c Zc + l``. A negative value means bit 1.

Channel buffer and load
-----------------------

Line ``L`` of ``ld`` holds non-filler values ``32 L`` to ``32 L + 31``, value
``32 L + i`` in bits ``8 i + 7`` to ``8 i``. A block has
``ceil(NF_LEN / 32)`` lines and the values past NF_LEN in its last line are
ignored. Non-filler index ``p`` is circular-buffer index ``q = p`` when
``p < K' - 2 Zc`` and ``q = p + F`` otherwise, and ``q`` is code bit
``n = q + 2 Zc``.

When the previous decode has ended and the channel buffer holds a whole block,
the engine loads its APP memory. Lane ``l`` of column ``c`` (``n = c Zc + l``)
gets:

#. 0 when ``l >= Zc`` or ``c < 2`` (punctured columns),
#. +511 when ``K' <= n < K`` (filler bits, known to be 0),
#. the channel value of ``n`` when its non-filler index is below NF_LEN,
#. 0 otherwise (positions at or beyond Ncb).

The load writes one column per cycle and every column of the graph is
loaded, whatever ROWS is. The first read slot comes ``N_col + 7`` cycles after
the load starts. The hard decisions of the systematic columns start from the
loaded values.

Decoding
--------

The check rows run in the layer order of the schedule (below), skipping every
row at or above ROWS. A layer reads each of its columns in its read order,
one per read slot. For edge ``k`` of the layer (its position in the read
order) on column ``c`` with shift ``s = V mod Zc`` (V of the command's set
index ILS), the read gives the rotated vector

``P[j] = APP[c][(j + s) mod Zc]`` for ``j < Zc``,

where ``APP[c]`` is the column as the read sees it (see `Timing`_). The
layer's old message on the edge is ``R_old[j]`` (below) and the edge's
variable-to-check value is ``Q[j] = P[j] - R_old[j]``, kept at full width. Its
sign bit ``t_k[j]`` is 1 when ``Q[j] < 0`` and its magnitude is
``min(|Q[j]|, 127)``.

The min finder keeps, per lane, ``min1`` and ``min2`` (both start at 127) and
``idx`` (starts at 0). It takes the edges in read order. A magnitude below ``min1`` moves
``min1`` to ``min2``, becomes ``min1`` and sets ``idx = k``. Otherwise a
magnitude below ``min2`` replaces ``min2``. Ties keep the older edge. After
the last edge the layer's new message is stored in compressed form:

* ``m1 = max(min1 - OFFSET, 0)``, ``m2 = max(min2 - OFFSET, 0)``,
* ``idx``,
* ``sp``, the XOR of ``t_k`` over the layer's edges,
* and the signs ``t_k`` of every edge.

The message of a stored row on edge ``k`` is ``R[j] = -mag`` when
``sp[j] XOR t_k[j]`` is 1, else ``+mag``, with ``mag = m2[j]`` when
``idx[j] = k`` and ``m1[j]`` otherwise. ``R_old`` is this message from the
row's previous iteration, and 0 in the first iteration. ``R_new`` is the
message just formed.

The writes of a layer go in its write order. The write of edge ``k`` forms
``D[j] = R_new[j] - R_old[j]`` and rotates it back,
``D_nat[(j + s) mod Zc] = D[j]``. It then reads the column again, as it is
then (see `Timing`_), adds ``D_nat`` lane by lane, saturates to -511 to 511
and writes the sum. Lanes at or above Zc stay 0. A write never overwrites
another write, so no update is lost, although a read can miss a write that
comes after it (a stale read).

Example: a lane reads APP = 40 on an edge whose old message is -12, so
``Q = 52``. If the layer's new message on this edge is +9, then
``D = 9 - (-12) = 21``, and when the column holds 35 at the time of the write
(another layer changed it meanwhile), it becomes 56.

Schedule
--------

``model/ldpc_schedule.py`` holds both base graphs and the schedule. Run as a
script, it writes the three constant tables ``pud_bg_entry_rom.v``,
``pud_bg_layer_rom.v`` and ``pud_crc_rom.v`` into ``rtl/engine/``, or into the
folder given as its argument. ``schedule(bg)``
returns the layers in order, each with its row, its read order (columns), its
write order (columns), its idle slots (``idle_before[k]`` empty read slots
just ahead of read ``k``) and the V values of its columns for the 8 set
indices. An idle slot belongs to the layer of the read that follows it, so it
is skipped with that layer's row. Each graph has at most 12 idle slots, so an
iteration with every row active takes at most 328 read slots at BG1 and 209
at BG2.

The layer order comes from a search that anneals it against the stale reads
of an iteration with every row active (``--search BG STEPS``, or
``--search BG STEPS ROWS,ROWS,.. SEED`` to weigh the stale fractions at several
row counts), and the result is kept in ``LAYER_ORDER``. Within each layer the
reads go in the order in which their columns become fresh, and the writes in
the order in which later layers read their columns. The idle slots are then
placed one at a time where each lowers most the sum of the stale fractions at
46, 30, 20 and 10 rows (BG1) or 42, 30, 18, 18, 18 and 10 rows (BG2), and
they are kept in ``IDLE_SLOTS`` (``--idles BG`` searches them again). The
search stops early when no single slot helps, so a graph can use fewer than 12.

We weigh 18 rows heavily at BG2 because that is where an rv 0 block of
K' = 416 at Zc = 52 and rate 1/3 ends, and stale reads there cost most of the
fixed-point loss against the 0.2 dB limit. The BG2 order comes from
``--search 2 20000 18,18,42 13``. It gives up a few stale reads at 42 rows
for many fewer at 18 and below.

``--joint BG STEPS ROWS:WEIGHT,.. SEED`` anneals the layer order, the read and
write order of every layer and the idle slots together, starting from the
committed schedule, against the weighted stale fractions at the given row
counts. It prints the constants, and a graph whose column orders it set keeps
them in ``COLUMN_ORDERS`` instead of taking them from the rule above. No graph
uses it today. It can cut the stale reads a good deal, but at 18 rows of BG2
that bought no BLER. The stale reads there fall mostly on three columns
that nearly every layer reads: column 1 is in 14 of the 18 rows, column 11 in
12 and column 0 in 11. A layer sees another layer's write only 12 slots or
more after that layer's last read, and an 18-row iteration has 105 edges and
at most 12 idle slots, so most reads of these columns are stale in any order.
Joint schedules with 34 stale reads instead of 48 at 18 rows, or with extra
weight on columns 0 and 1, and a 9-cycle loop in the model all left the ratio
of fixed-point to float BLER at 18 rows where it was, so the committed BG2
schedule stays.

``python3 model/ldpc_schedule.py --summary`` prints the layer order, the idle
count and the stale reads per iteration with every row active.

==========  ==========  ====================================
graph       idle slots  stale reads per iteration at rows
==========  ==========  ====================================
BG1         8           104 (46), 107 (30), 97 (20), 63 (10)
BG2         9           79 (42), 64 (30), 48 (18), 33 (10)
==========  ==========  ====================================

Timing
------

Read slots are numbered from 0, the first read slot of the decode. An
iteration has ``L`` slots, the reads and idle slots of its active layers, and
iteration ``i`` takes slots ``T_i = i L`` to ``T_i + L - 1``. The slots run
back to back across layers and iterations.

Let ``r_last`` be the slot of a layer's last read and ``d`` its degree. Its
writes take ``d`` consecutive cycles from

``W = max(r_last + 11, W_prev + d_prev)``,

where ``W_prev`` and ``d_prev`` belong to the active layer before it (the last
layer of the previous iteration for the first layer of an iteration, and no
term at all for the very first layer of the decode). Write ``j`` of the layer
happens at cycle ``W + j`` on the same count as the read slots.

Visibility follows one rule for both streams:

    A write at cycle ``w`` is seen by a read at slot ``r`` exactly when
    ``w < r``, and by the column re-read of a write at cycle ``w'`` exactly
    when ``w < w'``.

A model can therefore keep one APP array and apply, cycle by cycle, first the
read of that cycle and then the write of that cycle. The edge messages
(``R_old`` and the signs) of a row never race, because a row comes back only
one iteration later.

In the RTL the 11 cycles are the read of the APP memory, three stages of the
forward shift network, the subtraction, the magnitude, the min finder, the new
row and its queue (9 cycles to the launch of the first write), and then two
cycles of the difference and the inverse shift network up to the re-read,
whose data meets the rotated difference one cycle later. A read that comes 12 slots or more after a
layer's last read sees that layer's first write.

The APP memory is held twice, one copy for the reads and one for the
re-reads, and both copies take every write. Both copies are read in every
cycle and the words of idle slots are dropped, because a gated read enable
drives every tile of a copy and misses the clock before layout buffering.
This does not change the visibility rule above.

Early stop and output
---------------------

**Syndrome.** The read of edge ``k`` also gives hard decisions
``h_k[j] = (P[j] < 0)``. A layer's parity check passes when the XOR of
``h_k`` over its edges is 0 in every lane below Zc. A write flips a sign when,
in some lane, the re-read value and the written value differ in sign. The
window of iteration ``i`` is the writes at cycles ``T_i`` to ``w_last(i)``,
the cycle of the last write of iteration ``i``'s last layer, so the late
writes of iteration ``i - 1`` count in it as well. The syndrome of
iteration ``i`` is clean when every active layer of iteration ``i`` passes and
no write in its window flips a sign. The columns then hold a code word of the
active rows, because every read of the iteration saw the same signs.

**Snapshot.** The snapshot of iteration ``i`` is the hard decision of code
bits 0 to ``K' - 1`` after every write up to ``w_last(i)``. Filler positions
count as 0.

**CRC.** During the next iteration the engine checks the CRC of snapshot
``i``: CRC24B when C > 1, otherwise the CRC that CRC_SEL names (CRC24A or
CRC16). It passes when the remainder of the K' bits, first bit first, is 0.
The check takes ``Kb + 4`` cycles.

**Decision.** Iteration ``i`` is decided ``Kb + 8`` cycles after
``w_last(i)``, in this order:

#. ES_SYN set and the syndrome of iteration ``i`` clean: stop with
   ``PUD_STOP_SYNDROME``.
#. ES_CRC set and the CRC of snapshot ``i`` passing: stop with
   ``PUD_STOP_CRC``.
#. ``i + 1`` equals the block's cap (ITER_LIMIT without GOV): stop with
   ``PUD_STOP_LIMIT``.
#. GOV set, ``i + 1 >= MIN_ITER`` and TIME in this cycle not before the
   block's backstop time (see `Governor`_): stop with ``PUD_STOP_DEADLINE``.

Otherwise the decode goes on. A block whose snapshot passes in its last
iteration therefore stops with ``PUD_STOP_SYNDROME`` or ``PUD_STOP_CRC`` and
``ITERS`` equal to its cap. Reads of iteration ``ITER_LIMIT`` never start, and
the reads of the iteration after a cap or deadline stop are dropped like
those after an early stop.
At a stop, reads and writes still in flight are dropped. The block's result
is snapshot ``i`` and its iteration count is ``i + 1``, whichever rule
stopped it.

**Output.** The result waits in the output buffer and leaves on ``dec`` in
``ceil(K' / 64)`` beats, bit ``64 b + i`` of the block in bit ``i`` of beat
``b``, with the bits past K' in the last beat at 0. ``m_dec_hdr`` holds SLOT,
CB, C, KP, CRC_SEL, A, TAG, GOV, CBS and DEADLINE of the command, ITERS (the
iteration count), STOP, and the governor's CAP, T, DURATION and CAPPED, which
every block carries, governed or not. When the output buffer is still full at a decision, the engine waits
before it copies the result in. This is the one wait of the engine, and it
comes after the decision, so it never changes a decode.

Soft output
-----------

A block whose command has SOFT set also leaves as a soft packet on the
``m_soft`` port, in the engine's own block order. Its values are what the APP
memory holds when the engine stops the block, read out in the layout of the
8-bit HARQ image. A block without SOFT has no soft packet, and the engine runs
it exactly as it would without the soft path.

**Which writes the values hold.** Let ``i`` be the iteration whose decision
stops the block and ``D = w_last(i) + Kb + 8`` its decision cycle, on the
count of the read slots (see `Timing`_). The soft values are the APP memory
after every write of the decode at a cycle ``w <= D - 2``. The decode here
holds the iterations below ITER_LIMIT of the command, even when GOV gives the
block a lower cap, because the read stream runs on to ITER_LIMIT whatever the
cap is. A write at cycle ``w`` reaches the memory at ``w + 2``, and the stop
drops every write that has not reached it by ``D``.

The writes of iteration ``i`` all come before ``w_last(i)``, so the values
hold every write of iterations 0 to ``i``. When ``i + 1`` is below ITER_LIMIT
they also hold the writes of iteration ``i + 1`` at cycles up to ``D - 2``.
This is the same for every stop reason (syndrome, CRC, limit or cap,
deadline). A block that stops in iteration ``ITER_LIMIT - 1`` has no writes of
a next iteration, because reads of iteration ITER_LIMIT never start. The
reads of iteration ``i + 1`` that come before ``D`` change nothing by
themselves, but the writes that follow them take their values from them as
usual, stale reads included.

For example, a BG1 block with every row active that stops on its CRC at
iteration 2 of an ITER_LIMIT of 5 carries the 28 writes of iteration 3 that
land from ``w_last(2) + 1`` to ``D - 2``, which are the first writes of
iteration 3's first layer. A BG2 block with every row active carries 12. The
model can follow the rule directly: it applies the events of the timeline
in cycle order as before, goes on past ``w_last(i)`` up to and including the
writes at ``D - 2``, and takes the APP array then.

**Values.** Non-filler index ``p`` of the packet is circular-buffer index
``q`` and code bit ``n = q + 2 Zc`` as on ``ld`` (see `Channel buffer and
load`_). Its soft value is the APP value of code bit ``n`` saturated to
[-127, 127], positive for bit 0. The two punctured columns and the filler
positions are not sent. Columns at and above ``Kb + ROWS`` are never written
by the decode, so their values are the loaded channel values, with -128 sent
as -127.

**Signs against the hard output.** The hard output is snapshot ``i``, taken
after the writes up to ``w_last(i)``, while the soft values carry the early
writes of iteration ``i + 1`` as well, and any of these can move a value
across zero. With a CRC stop the hard output is the snapshot that passed,
which by the decision is one iteration older than the APP memory, and since
the CRC says nothing of the parity rows such flips are not rare. With a
syndrome stop the hard output is a code word of the active rows, and a
write of iteration ``i + 1`` between the close of the syndrome window and
``D - 2`` can still flip a sign (a lane at +3 that gets a difference of -8
ends at -5). A sign check of soft values against the hard output or its
re-encoding must therefore exempt the positions whose sign changed after
``w_last(i)``.

**Packet.** A packet has ``ceil(NF_LEN / 32)`` lines. Line ``L`` holds values
``32 L`` to ``32 L + 31``, value ``32 L + j`` in bits ``8 j + 7`` to ``8 j``,
and the bits past NF_LEN in the last line are 0. ``m_soft_last`` marks the
last line, and ``m_soft_hdr`` holds SLOT, CB and TAG of the command, and
LAST_CB set when ``CB = C - 1``, on every line of the packet.

**Copy.** The values leave the APP memory through a copy into the engine's
soft buffer. A block with SOFT leaves the output state (where its result goes
into the output buffer) only when the soft buffer is free, and its copy
starts in that cycle. The APP memory samples the copy's read of column ``c``
(on the re-read port) at the end of cycle ``c + 2`` after the start, for all
``N_col`` columns, and the saturated column is written into the soft buffer
two cycles later. The next block's load writes column ``c`` at the end of
cycle ``c + 4`` at the earliest, so the copy stays ahead of it and costs no
decode cycle. Between a stop and the next
decode no re-read is in flight, so the port is free. A copy runs whether or
not another block is waiting.

While the soft buffer holds a block that the packer has not read out, a
second block with SOFT waits in the output state, and the blocks behind it
wait with it. Like the wait for the output buffer, this comes after the
decision and never changes a decode. A block without SOFT never waits for
the soft buffer. ``start_eta`` leaves the wait out, as it leaves out the wait
for the output buffer.

**Soft buffer.** The buffer holds one block as ``ceil(Z_LANES / 32)`` banks of
68 words by 256 bits. Bank ``b`` holds lanes ``32 b`` to ``32 b + 31`` of every
column at the column's address. At 384 lanes that is 12 banks, each on four
``fakeregfile_128x64`` macros, so 48 macros per engine. Lanes at and above
Zc hold 0, as the APP memory does.

**Packer.** The packer (``pud_ldpc_pack``) is the inverse of the channel
buffer's writer. It walks the non-filler code bits from column 2 lane 0 and
takes, in each step, the longest piece that fits the current line: up to the
line's end, the filler gap, NF_LEN, or the column's end. At the filler gap
(non-filler index ``K' - 2 Zc``) one step jumps to column ``Kb`` lane 0, the
first code bit after the fillers, whatever F is. Each step reads the bank of
its first lane and the bank after it, and a 64-value rotation puts the piece
in place behind the values that the line already holds. When Zc is a
multiple of 32 from 64 up, the bank after the last one of a column is bank 0
of the next column, read at the next address in the same cycle, so a line
crosses a column boundary in one step. A line is sent when it is full or
when NF_LEN is reached, with zeros past NF_LEN. The walk depends on the
command alone and runs ahead of the data on credits of an 8-line output
FIFO, so the soft stream's backpressure stops it without a bubble.

==========================================  ==================================
lifting size                                steps of a packet
==========================================  ==================================
multiple of 32, from 64 up                  one per line, and at most two more
                                            at the filler gap
any other from 32 up                        one per line, and one more for
                                            every line that crosses a column
                                            boundary or the filler gap, and
                                            the jump
below 32                                    one per column piece and the jump
==========================================  ==================================

**Rate.** The first line of a packet is offered ``N_col + 9`` cycles after
the copy starts, and with ``m_soft_ready`` high the packer takes one step a
cycle, so a packet of BG1 at Zc = 384 (792 lines) takes at most 794 cycles
from its first line to its last. The soft buffer is held from the copy's
start until the packer's last step, ``N_col + 5`` cycles plus the steps (867
cycles for that block), and the next copy may start in the following cycle.
An engine that gets its channel lines at one a cycle needs about as long for
the next block's lines and load (912 cycles in ``make
test-engine_soft_rate``, where every block stops after one iteration), so
the soft path holds up an engine only when the soft stream is held or the
lines come faster than that. Per engine the SOFT rate with early stops is
therefore one soft line a cycle while packing, and one BG1 Zc = 384 block
per 867 cycles at best, 8,448 bits or 3.9 Gb/s at 400 MHz.

On the large build the two engines together can fill a soft port of one
line a cycle, so there a BG1 Zc = 384 block takes 792 cycles of the port
(4.27 Gb/s). The small build's one engine gives one such block per 867
cycles (3.9 Gb/s). Both are above the ingest's 2.13 Gb/s at rate 1/3, so SOFT
jobs run at the ingest's rate unless a block's E is below 12,672 LLRs on the
large build (792 beats of 16) or 6,936 on the small one (867 beats of 8).
Such a block comes in faster than its soft packet leaves, and the job runs
at the soft rate.

Governor
--------

The load of a block starts in the cycle after the engine takes it from its
channel buffer, with the load count at 0, and this is the cycle whose TIME
becomes the block's time stamp ``t``. Its first read slot comes ``N_col + 7``
cycles later. Because the decode never stalls, iteration ``i`` is decided at
``t + T_DEC + i T_ITER`` exactly, where T_ITER is the iteration's read slots
and T_DEC the decision of iteration 0 by the rules of `Timing`_ and
`Early stop and output`_. ``dv/engine/gen_iteration_timing.py`` computes both
from the schedule and writes the interface chapter's table.

The governor (``pud_ldpc_gov``) works out the cap one step per cycle from
``t``, counted as step 0:

======  =====================================================================
step    work
======  =====================================================================
0       ``t`` taken, ``n = ceil((C - CB) / ENGINES)``, ``MIN_ITER T_ITER``
1       ``n T_ITER``, ``n T_LOAD``, ``n - 1`` and ``T_LOAD + MIN_ITER T_ITER``
2       numerator ``DEADLINE - t - T_TAIL - n T_LOAD`` (32 bits, signed), and
        ``n - 1`` times each byte of ``T_LOAD + MIN_ITER T_ITER``
3       ``(n - 1)(T_LOAD + MIN_ITER T_ITER)`` from the two halves, the
        numerator's sign, and whether the numerator reaches ``64 n T_ITER``
4       backstop time ``DEADLINE - T_TAIL - (n - 1)(T_LOAD + MIN_ITER T_ITER)``
4 to 9  one restoring step per quotient bit, from bit 5 down, on 23 bits, with
        the divisor ``32 n T_ITER`` halved every step
10      cap ``min(max(q, MIN_ITER), ITER_LIMIT)``, with q taken as 0 for a
        negative numerator and as 64 from step 3
======  =====================================================================

Until step 10 the cap is ITER_LIMIT, and without GOV it stays so. The first
decision comes at least 132 cycles after ``t``, so the cap and the backstop
time are always settled before they are used. ENGINES is the build's engine
count (``PUD_ENGINES``), and the ceiling is formed for one or two engines
only. Every multiplication has registered operands and a registered
product.

Every register of the governor is reset, and each is only as wide as the
values it can hold: ``T_LOAD + MIN_ITER T_ITER`` stays below 2^15 and the
backstop's product below 2^23, and the divisor never needs its top bit.
Before the first load the cap, stamp, backstop time and duration read 0, and
from the first load on they are as without the reset. The low five bits of
``n T_LOAD`` are still 0 in every cycle, because T_LOAD is a multiple of 32,
and synthesis drops them.

The backstop is the one place where TIME is compared in the cycle it is
used: the decision subtracts the backstop time from ``time_now`` and takes
the sign. Both operands come straight from registers (the register file's
TIME and the governor's backstop time), so the compare ends in the stop
logic and nowhere else. The engine laid out alone sees ``time_now`` as a port
with the layout's input delay of 500 ps, and there the path from that port
through the compare to the flush of the streams is the latest one that
synthesis estimates (``make pnr-engine_lanes``), still met. A write to TIME therefore moves the backstop of a
block that is decoding from the next cycle on, as the interface chapter
says, while its cap stays as granted.

``DURATION`` counts from 0 in the stamp's cycle, stops at the decision that
stops the block and saturates at 65,535, so an ungoverned block reports
``T_DEC + (ITERS - 1) T_ITER``. CAPPED is GOV and a cap below ITER_LIMIT.

**Start estimate.** ``start_eta`` tells the scheduler when a block handed to
this engine now would start its load. It is the sum of two terms,
registered, and saturates at ``2^PUD_ETA_W - 1``:

* for every command the engine has accepted whose load has not started,
  ``T_LOAD + ITER_LIMIT x T_ITER`` of that command (a block in the command
  queue or waiting in the channel buffer counts with its whole decode at its
  limit),
* for the block in the load or decode, ``(cap - d) x T_ITER``, where ``d`` is
  the number of its decisions so far, and 0 once it has stopped. Before step
  11 of its load the cap is taken as ITER_LIMIT.

``start_eta`` shows a command from the fourth cycle after ``s_cmd`` accepts
it, and the command's term moves from the first sum to the second in the
fourth cycle after its load starts (both terms change in the same cycle), so
the estimate lags the engine by four cycles at most. It leaves out the fill of
the channel buffer and the wait for the output buffer, which the scheduler
sees for itself. The scheduler uses the estimate only to place governed
blocks.

Structure
---------

The engine is split along its pipeline. The APP memory sits with the write
pipeline, because both streams' forwarding comes from the writes in flight.

=====================  ==========================================================
module                 contents
=====================  ==========================================================
``pud_ldpc_engine``    command queue, block state, load into the APP memory,
                       active layer list, statistics
``pud_ldpc_chbuf``     channel buffer and its line writer
``pud_ldpc_read``      read sequencer, entry ROM, read pipeline (forward rotation,
                       old messages, parity), check row and edge sign memories
``pud_ldpc_cnu``       min finder, edge queue, old and new row queues, write
                       sequencer
``pud_ldpc_write``     APP memory (two copies), forwarding, message difference,
                       inverse rotation, re-read and saturating add
``pud_ldpc_stop``      syndrome windows, hard decisions, snapshot, CRC feed and the
                       stop decision, with the governor's cap and backstop
``pud_ldpc_gov``       time stamp, cap, backstop time, decision duration and start
                       estimate
``pud_ldpc_crc``       CRC of the snapshot, one column per cycle
``pud_ldpc_out``       output buffer and beat packer
``pud_ldpc_soft``      soft copy, saturation and soft buffer
``pud_ldpc_pack``      column-to-line packer of the soft buffer and its output FIFO
``pud_ldpc_rem``       shift remainder ``V mod Zc``
``pud_shift``          cyclic shift network, forward and inverse
``pud_bg_entry_rom``   generated entry table (column, position, write slot, shifts)
``pud_bg_layer_rom``   generated layer table (row, first entry, entries, degree)
``pud_crc_rom``        generated CRC step table per CRC type and lifting size
=====================  ==========================================================

The memory tiles behind an address are a heavy load, and before layout
buffering they made the clock miss wherever the same net also fed a pipeline
register or came out of an adder. The read addresses of both APP copies
therefore come from copies of the column registers, and the channel buffer
address from a copy of the load count, each driving the tiles alone. The two
edge queue addresses are registers that follow the sums they stand for. The
channel buffer's column clear is split into copies as well, and the idle
output takes a copy of the output buffer's load enable, whose own net reaches
every flop of the buffer. The copies carry the ``keep`` attribute, because synthesis would otherwise join them with the
registers they copy. The shift columns of the entry ROM are a second instance
of the ROM with its own copies of the address and the graph bit, and the
lifting set is decoded one-hot into a register, so the pick of V after the
ROM is one AND-OR level. The channel buffer keeps the lanes left in the
current line as a register and compares the line, column, block and gap
distances pairwise in parallel, with the difference for every possible take
formed alongside, so its step is one compare deep. The re-read's forwarding
selects compare the columns that will meet one cycle ahead and are held in
eight kept copies, each driving a share of the lanes. The saturating add is
formed for all three bases (the two writes in flight and the re-read) side by
side, and the copies select among the three results, so their load no longer
stands in front of the adders. The sign flips of a
write leave the saturating add as one OR per group of eight lanes, and the
stop unit registers them and joins the groups a cycle later. The flip of the
write just before an iteration's last one is then still in that register
when the iteration ends, so the stop unit takes it into the syndrome by hand,
and the clean flag is complete one cycle after the iteration end instead of
in it, still Kb + 6 cycles ahead of the decision. None of this adds a cycle,
so the read and write timeline and the decision cycles of this chapter are
the same with or without it.

The active layer lists and the output buffer's columns are padded with zeros
up to the range of the index that selects from them (64 layers, 32 columns),
and the CRC step table is filled entry by entry with constant indices. No
read can then pass the end of an array, even from a state that no reset
leads to, which the equivalence check of a netlist needs.

Cycle budget
------------

With every row active an iteration takes at most ``316 + 12`` slots at BG1
and ``197 + 12`` at BG2. A block that runs I iterations takes ``N_col + 7``
cycles to its first read slot, ``I L`` read slots, the write tail of its last
iteration (at most 40 cycles) and ``Kb + 8`` cycles to the decision. The
engine testbench checks the slots per iteration, and the engine checker
asserts that a block decides within ``N_col + 8 + ITER_LIMIT x (E + 12) + 80``
cycles of its load start, with E the graph's 316 or 197 edges.

The schedule generator checks that the edge queue (64 entries) never
overflows for any row count from 4 up, and that an iteration's write tail
ends before the iteration after next starts, and that at most 8 layers hold
old and new rows while they wait for their writes.

Shift network
-------------

``pud_shift #(LANES, WIDTH)`` rotates the first Zc lanes of its input by s,
``out[j] = in[(j + s) mod Zc]`` for ``j < Zc``, and sets the lanes at and above
Zc to 0. It needs ``2 <= Zc <= LANES`` and ``0 <= s < Zc``. For ``j < Zc - s``
the output lane takes the input shifted down by s lanes, and for the other
lanes below Zc it takes the input shifted up by ``Zc - s``. Both barrel
shifters run side by side over three pipeline stages, and the last stage
selects per lane and masks. The output is registered, three cycles after the
input, and Zc and s travel with the data.

Each engine has two networks. The forward one rotates APP values by s and the
inverse one rotates differences by ``(Zc - s) mod Zc``. The shift values come
from the base-graph ROM as ``V mod Zc``. A small pipelined unit forms the
remainder with ``Zc = a 2^j`` and an odd ``a`` of at most 15, as
``((V >> j) mod a) 2^j + (V mod 2^j)``, where the inner remainder is nine
conditional subtractions of ``a 2^m``.

The Zc registers of the first two stages are kept in each network. Both
networks see the same Zc, so synthesis would otherwise merge the forward
network's copies into the inverse one's, and those then drive the lane masks
of both networks, which set the large build's latest path by the layout
estimate.

Verification
------------

``dv/engine/README.rst`` lists the engine tests and the vector format. The
schedule variant ``r2`` of ``schedule(bg, "r2")`` moves one shared column to
the end of one layer's write order and the start of the next, once with the
two writes a cycle apart and once two cycles apart, so that the forwarding
into the re-read is exercised. It also starts each iteration with an idle
slot.

The stop decision is proved twice, on the stop unit alone for every iteration
limit, cap and backstop time, and on the whole engine at 32 lanes for small
blocks, and a bound checker on the stop unit (``pud_ldpc_stop_chk``) asserts
the same rules in every simulation. A second checker
(``pud_engine_gov_chk``) ties each block's ``t`` to the first cycle of its
load, holds its cap between MIN_ITER and ITER_LIMIT, and checks every step of
the governor against the cap and backstop formulas. The verification chapter
describes them under "Engine stop bound". The governor's cap and backstop
arithmetic is proved unbounded on its own, as described there under
"Governor arithmetic".

The soft path has a bound checker of its own (``pud_engine_soft_chk``). It
checks the soft stream's handshake and a header that stays constant over a
packet, that no APP write reaches a column of a stopped SOFT block before the
copy has read it, that the copy's reads sit on the re-read port, that a copy
starts only into a free soft buffer and packing only after the copy, that
the buffer is never written while the packer reads it, that the output FIFO
never overflows, and that every packet has ``ceil(NF_LEN / 32)`` lines. The
engine bench compares every soft line with ``engine_ref.py``, which takes the
APP image at ``D - 2`` of each iteration, and the soft buffer and packer have
a bench of their own against the HARQ image layout.
