Interface specification
=======================

This chapter gives everything that can be seen at the ports and registers of
``pud_top``. A job is described by a 512-byte descriptor in a ring in system
memory. Software writes descriptors, advances the ring tail, and streams the
job's soft bits on the LLR port. The block returns the UCI soft values on three
streams, the decoded transport block on a fourth, and a completion record in
a register FIFO.

All ports are synchronous to ``clk``. ``rst_n`` is a synchronous active-low
reset. While ``rst_n`` is low no ``valid`` or ``ready`` output is asserted and
no transfer is accepted on any port. A reset of one cycle is enough. AXI byte order is little-endian. Soft
values are 8-bit two's complement numbers, positive for bit 0. An input LLR of
-128 is read as -127, so every soft value inside and out of the block lies in
[-127, 127].

Builds
------

``pud_top`` is built in two configurations from one source tree. The file
list selects the build.

==========  =====  =====  ==========================================
parameter   large  small  meaning
==========  =====  =====  ==========================================
ENGINES     2      1      layered decoder engines
LLR_LANES   16     8      LLRs per beat on ``s_axis_llr``
Z_LANES     384    384    lanes per engine
UCI_LANES   32     32     soft values per beat on the UCI streams
==========  =====  =====  ==========================================

Ports
-----

============================  =====  ==========================================================
port group                    dir    protocol
============================  =====  ==========================================================
``clk``, ``rst_n``            in     clock, synchronous active-low reset
``s_axil_*``                  slave  AXI4-Lite, 12-bit address, 32-bit data, registers
``m_axi_desc_*``              mstr   AXI4 read, 40-bit address, 64-bit data, 4-bit ID
``s_axis_llr_*``              slave  AXI4-Stream, LLR_LANES x 8 bits, tkeep, 2-bit tuser, tlast
``m_axi_harq_*``              mstr   AXI4 read and write, 40-bit address, 256-bit data, 5-bit ID
``m_axis_ack_*``              mstr   AXI4-Stream, 256 bits, tkeep, 18-bit tuser, tlast
``m_axis_csi1_*``             mstr   as ``m_axis_ack_*``
``m_axis_csi2_*``             mstr   as ``m_axis_ack_*``
``m_axis_tb_*``               mstr   AXI4-Stream, 64 bits, tkeep, 18-bit tuser, 1-bit tid, tlast
``m_axis_soft_*``             mstr   AXI4-Stream, 256 bits, 26-bit tuser, tlast
``irq``                       out    level, high while an enabled interrupt is pending
============================  =====  ==========================================================

The AXI masters issue INCR bursts with full-width beats only (``arsize`` and
``awsize`` equal to the bus width). They have no lock, cache, protection,
QoS or region signals, and the interconnect should drive its defaults for
them. The descriptor master uses ID 0 only. The HARQ master uses IDs 0 to 31.

Registers
---------

The register file is 32 bits wide. Reserved bits read as 0 and ignore writes.
Accesses must be full-word, and ``wstrb`` is ignored. Every access gets an
OKAY response, whatever its address. A write to a read-only register, to an
offset that holds no register or to an offset whose bits 1 and 0 are not both
0 is ignored and has no side effect. For example, a write to COMP_DATA0 does
not pop the FIFO and a write to STATUS changes nothing. Offsets that hold no
register, unaligned offsets and the write-only registers COMP_POP and
STAT_CLEAR read as 0. ``include/pud_regs.h`` gives the same map to software.

The slave serves one read and one write at a time. A write may present its
address and data in either order or together, and takes effect in the cycle
after both have been accepted. A read returns the value that the register
holds in the cycle its address is accepted, so a read accepted in the cycle
in which a write takes effect returns the value before the write. An access
offered while ``rst_n`` is low is accepted in the first cycle after the
reset.

======  ===============  ======  ===========================================================
offset  name             access  fields
======  ===============  ======  ===========================================================
0x000   ID               RO      0x50554401
0x004   BUILD            RO      [3:0] ENGINES, [12:8] LLR_LANES, [24:16] Z_LANES
0x008   CTRL             RW      [0] ENABLE descriptor fetch, [1] QUIESCE
0x00C   STATUS           RO      [0] IDLE, [1] QUIESCED, [8:4] jobs in flight
0x010   IRQ_STATUS       RW1C    [0] COMPLETION, [1] ERROR, [2] STRAY, [3] QUIESCED
0x014   IRQ_ENABLE       RW      same bits as IRQ_STATUS
0x018   RING_BASE_LO     RW      [31:9] ring base address bits 31 to 9
0x01C   RING_BASE_HI     RW      [7:0] ring base address bits 39 to 32
0x020   RING_SIZE        RW      [15:0] descriptors in the ring, 1 to 65535
0x024   RING_TAIL        RW      [15:0] software producer index
0x028   RING_HEAD        RO      [15:0] hardware consumer index
0x02C   COMP_LEVEL       RO      [4:0] records in the completion FIFO
0x030   COMP_POP         WO      write 1 to [0] to drop the head record
0x034   TIME             RW      [31:0] free-running cycle counter
0x040   COMP_DATA0       RO      head record word 0, 0 when the FIFO is empty
0x044   COMP_DATA1       RO      head record word 1
0x048   COMP_DATA2       RO      head record word 2
0x04C   COMP_DATA3       RO      head record word 3
0x05C   STAT_CLEAR       WO      write 1 to [0] to clear every statistics counter
0x060   STAT_JOBS        RO      completion records written
0x064   STAT_BLOCKS      RO      code blocks decoded
0x068   STAT_CRC_FAIL    RO      transport blocks whose CRC failed
0x06C   STAT_ITERS       RO      decoder iterations
0x070   STAT_EARLY_STOP  RO      code blocks that stopped on a clean syndrome or a passing CRC
0x074   STAT_FRAME_ERR   RO      jobs with a framing error, plus beats dropped between jobs
0x078   STAT_DESC_ERR    RO      jobs rejected by the descriptor checks (DESC)
0x07C   STAT_AXI_ERR     RO      R beats and B responses with an error response, on either master
0x080   STAT_STRAY       RO      R and B beats that matched nothing outstanding
0x084   STAT_LATE        RO      governed jobs whose TB status beat left after DEADLINE
0x088   STAT_CAPPED      RO      governed code blocks whose cap was below ITER_LIMIT
0x08C   STAT_DL_STOP     RO      code blocks stopped by the governor's deadline backstop
0x090   STAT_SOFT        RO      soft packets sent whole, without ABORT
0x094   PARK_BASE_LO     RW      [31:9] park ring base address bits 31 to 9, ignored unless STATUS.IDLE
0x098   PARK_BASE_HI     RW      [7:0] park ring base address bits 39 to 32, ignored unless STATUS.IDLE
0x09C   PARK_BLOCKS      RW      [7:0] slots of 25,600 bytes in the park ring, 0 to 255, ignored unless STATUS.IDLE
0x0A0   STAT_PREEMPT     RO      jobs that had a code block parked
0x0A4   STAT_PARKED      RO      code blocks parked
0x0A8   STAT_RESUMED     RO      parked code blocks sent to an engine
======  ===============  ======  ===========================================================

Statistics counters are 32 bits and saturate at their maximum.

TIME counts up by one every cycle from 0 after reset and wraps at 2^32. A
write sets it like any other register: in the cycle in which the write takes
effect TIME still shows the old count, and in the next cycle it holds the
written value, from which it goes on counting. Every use of TIME inside the
block (a block's time stamp, the backstop and LATE) sees the value that a read
accepted in the same cycle would return, so a time stamp taken in the cycle
in which a write takes effect gets the old count.

Jobs in flight (STATUS bits 8 to 4) counts the descriptor fetches issued less
the completion records written. STATUS.IDLE is set when no job is in flight
and every unit has finished its work, and STATUS.QUIESCED when IDLE and
CTRL.QUIESCE are both set.

Descriptor ring
---------------

The ring holds RING_SIZE descriptors of 512 bytes, descriptor ``i`` at
``RING_BASE + 512 i``. The base must be 512-byte aligned. Software fills
descriptors and then writes RING_TAIL. While CTRL.ENABLE is set and
QUIESCE is clear, the block fetches descriptor RING_HEAD whenever RING_HEAD
differs from RING_TAIL and one of its 16 job slots is free. Each fetch is one
64-beat burst with ID 0. RING_HEAD advances, wrapping to 0 at RING_SIZE, when
the fetch has been issued, and the next fetch may be issued before the
earlier ones have returned, so up to 16 descriptor reads can be outstanding
(one per busy slot). Because they share ID 0, the interconnect must return
them in the order they were issued, and the block takes each burst as the
descriptor of its oldest outstanding read. Software may reuse a descriptor's
memory once the job's completion record exists, or once RING_HEAD has moved
on by 17, because a read is issued only into a slot that an earlier
completion record has freed.

Software sets the ring up while CTRL.ENABLE is clear and STATUS.IDLE is set,
which holds after reset and after ENABLE has been cleared and the jobs in
flight have completed. RING_BASE_LO, RING_BASE_HI and RING_SIZE take writes
only then, and writes at other times are ignored. A RING_SIZE write empties
the ring, because it clears both RING_HEAD and RING_TAIL. The block then
fetches descriptor 0 first, once software has moved RING_TAIL on. Writes to
RING_BASE_LO and RING_BASE_HI move neither index. RING_TAIL can be written at
any time, and a RING_TAIL write of a value not below RING_SIZE is ignored, so
RING_SIZE must be written first. Software owns the ring's fullness: the block
treats RING_HEAD equal to RING_TAIL as empty.

Clearing CTRL.ENABLE stops further fetches. Fetches already issued complete
and their jobs run to the end. RING_HEAD and RING_TAIL keep their values, so
setting ENABLE again resumes fetching at descriptor RING_HEAD, and no
descriptor is skipped or fetched twice. For example, with RING_SIZE = 5,
RING_TAIL = 4 and RING_HEAD = 1 when ENABLE is cleared, the next fetch after
ENABLE is set again reads descriptor 1.

Descriptor
~~~~~~~~~~

A descriptor is 128 little-endian 32-bit words. Words 16 to 85 hold 14 symbol
records of 5 words each. Words 86 to 127 are ignored.

====  ========  ============================================================================
word  bits      field
====  ========  ============================================================================
0     15:0      TAG, returned with every output of the job
0     16        PART1, part-1 pass (HARQ-ACK and CSI part 1 only)
0     17        BYPASS, the LLRs arrive already descrambled
0     18        COMBINE, the HARQ buffer holds earlier transmissions of this TB
0     19        ES_SYN, stop early on a zero syndrome
0     20        ES_CRC, stop early on a passing code-block CRC
0     21        HARQ4, the job's HARQ regions hold 4-bit codes (see HARQ soft buffer)
0     22        GOV, the slot-deadline governor caps the job's iterations
0     23        CBS, the TB packet carries a status word per code block
0     31:24     MAGIC, must be 0xA5
1     20:0      A, transport block size in bits (0 for a UCI-only job)
1     24        BG, 0 for base graph 1, 1 for base graph 2
1     31:28     QM, modulation order 1, 2, 4, 6 or 8
2     2:0       NL, layers 1 to 4
2     5:4       RV, redundancy version
2     11:8      NSYM, symbol records in use, 1 to 14
2     21:16     ITER_LIMIT, 1 to 63
2     27:24     OFFSET, min-sum offset in message units
2     31:28     PROCESS, HARQ process 0 to 15
3     31:9      HARQ_BASE bits 31 to 9 (UE base, 512-byte aligned)
4     7:0       HARQ_BASE bits 39 to 32
5     31:9      PROC_STRIDE, bytes between HARQ processes, bits 31 to 9
6     14:0      NREF, circular-buffer limit N_ref in bits, 0 for none
6     21:16     MIN_ITER, the governor's iteration floor, 1 to ITER_LIMIT (read only with GOV)
6     24        SOFT, a soft packet per code block on ``m_axis_soft``
6     25        URGENT, the job may overtake earlier jobs at the engines (see the preemption chapter)
7     15:0      RNTI
7     25:16     NID, data scrambling identity
8     10:0      O_ACK, HARQ-ACK payload bits
9     20:0      G_ACK, HARQ-ACK LLRs in the job
10    10:0      O_CSI1, CSI part 1 payload bits
11    20:0      G_CSI1, CSI part 1 LLRs in the job
12    10:0      O_CSI2, CSI part 2 payload bits
13    20:0      G_CSI2, CSI part 2 LLRs in the job
14    20:0      G_ULSCH, UL-SCH LLRs in the job, punctured positions included
15    31:0      DEADLINE, in TIME units (read only with GOV)
====  ========  ============================================================================

A job that leaves HARQ4, GOV, CBS, SOFT and URGENT clear behaves exactly as in release 1.0,
bit for bit and cycle for cycle at every port, except for word 3 of its
completion record, which carries the ring index.

Symbol record ``s`` (0 to 13) occupies words ``16 + 5 s`` to ``20 + 5 s``.

====  ======  ========================================================================
word  bits    field
====  ======  ========================================================================
+0    11:0    NRE, data REs of the symbol sent on the LLR stream
+0    12      HOP, first symbol of the second frequency hop
+0    13      DMRS, the symbol carries DMRS
+1    11:0    RSV_CNT, reserved REs (HARQ-ACK of at most 2 bits only)
+1    27:16   RSV_D, spacing of the reserved REs
+2    11:0    ACK_CNT, HARQ-ACK REs
+2    27:16   ACK_D, spacing of the HARQ-ACK REs
+3    11:0    CSI1_CNT, CSI part 1 REs
+3    27:16   CSI1_D, spacing of the CSI part 1 REs
+4    11:0    CSI2_CNT, CSI part 2 REs
+4    27:16   CSI2_D, spacing of the CSI part 2 REs
====  ======  ========================================================================

The plan is L1 software's output of the UCI multiplexing procedure of 38.212,
6.2.7. In each symbol the data REs are numbered 0 to NRE - 1 in the order they
arrive, and every RE carries NL x QM LLRs. The block assigns every RE to a
class by these rules:

1. The reserved REs are REs ``j RSV_D`` for ``j < RSV_CNT``.
2. With a HARQ-ACK payload of 1 or 2 bits, the HARQ-ACK REs are elements
   ``j ACK_D`` for ``j < ACK_CNT`` of the reserved REs, counted in order.
   With a larger payload they are REs ``j ACK_D`` of the symbol, and
   RSV_CNT must be 0. This follows the standard, which counts the spacing of a
   1- or 2-bit HARQ-ACK over the reserved set.
3. CSI part 1 takes elements ``j CSI1_D`` for ``j < CSI1_CNT`` of the REs
   that are neither HARQ-ACK nor reserved.
4. CSI part 2 takes elements ``j CSI2_D`` for ``j < CSI2_CNT`` of the REs that
   are neither CSI part 1 nor HARQ-ACK of more than 2 bits. Reserved REs are
   available to it.
5. UL-SCH takes every other RE.

A HARQ-ACK RE of a 1- or 2-bit payload also stays in the class that owns the
reserved RE under rules 4 and 5. That class receives NL x QM zero LLRs in its
place, and the HARQ-ACK class receives the real LLRs.

For example, a symbol of 120 REs with RSV_CNT = 40, RSV_D = 3, a 1-bit
HARQ-ACK with ACK_CNT = 20 and ACK_D = 2 puts HARQ-ACK on REs 0, 6, 12 and so
on up to 114.

Descriptor checks
~~~~~~~~~~~~~~~~~

The front end rejects a descriptor whose MAGIC is wrong, whose QM, NL, NSYM,
BG or ITER_LIMIT is out of range, whose A needs a code block size that
38.212, 5.2.2 cannot form (K' not an integer, or Zc above 384), whose counts
do not fit their sets in some symbol (``(CNT - 1) x D`` not below the size of
the set that rule counts over, or D = 0 with CNT > 0), whose class LLR totals
from the plan differ from G_ACK, G_CSI1, G_CSI2 and G_ULSCH, or whose UCI
payload needs a rate-matched length of more than 8192 bits per polar segment.
A job is rejected too when a symbol record below NSYM has NRE = 0, because
such a symbol has no beat on the LLR stream. Records at and above NSYM are not
read. A job is also rejected when a polar-coded UCI class (O of 12 and more)
has a segment length E_UCI below ``K + n_PC``, the least that 38.212, 5.3.1
allows.
Here ``K = ceil(O / C_UCI) + L_UCI`` and ``E_UCI = floor(G / C_UCI)`` with the
class's own G, ``L_UCI`` is 6 for O of 12 to 19 and 11 above, C_UCI is 2 when
O >= 1013, or O >= 360 and G >= 1088, and 1 otherwise, and ``n_PC`` is 3 when
L_UCI is 6 and 0 otherwise. For example, a 12-bit CSI part 1 needs G >= 21
and a 1013-bit HARQ-ACK needs G >= 1036. The rule holds for the CSI part 2
class of a part-1 pass as well.
A descriptor is also rejected when a UCI payload and its LLR total disagree
(O = 0 with G > 0, or the reverse), when O is above 1706, when C is above 255,
or when RSV_CNT is not 0 in a job whose HARQ-ACK has more than 2 bits, or GOV
is set and MIN_ITER is 0 or above ITER_LIMIT.
A rejected job produces no output on any stream and no HARQ traffic. Its
completion record carries the DESC error flag, and the job's LLR beats are
still drained from the LLR stream. A descriptor read with an error response is
treated the same way with the DESC_AXI flag. The record's TAG and PART1
fields are taken from the first beat as it arrived. When that beat itself has
an error response, TAG and PART1 are 0. Every record carries the ring index of
its descriptor, so software can match any record, this one included, to its
descriptor.

Derived parameters
~~~~~~~~~~~~~~~~~~

The front end derives every code parameter from the descriptor by 38.212,
5.2.2 (segmentation, with the TB CRC of 24 bits when A > 3824 and 16 bits
otherwise), 5.3.2 (lifting size and K), 5.4.2.1 (N, Ncb with
``Ncb = min(N, NREF)`` when NREF is not 0, the E of each block, and k0 by
Table 5.4.2.1-2) and 6.3.2 for the UCI (polar code parameters and
segmentation, small block codes for 1 to 11 bits). BG comes from the
descriptor and is not derived. A job with COMBINE set runs every row of its
base graph in the decoder. A job without it runs only the rows whose parity
columns this transmission reaches, and never fewer than 4.

LLR stream
----------

=======================  ======================================================
signal                   meaning
=======================  ======================================================
``tdata[8 i + 7:8 i]``   LLR ``i`` of the beat
``tkeep[i]``             LLR ``i`` is present
``tuser[0]``             first beat of a symbol
``tuser[1]``             first beat of a job
``tlast``                last beat of a job
=======================  ======================================================

A job's beats carry its symbols in order. Every symbol starts on a new beat,
and only a symbol's last beat may be partial, with tkeep set on lanes 0 up to
the last LLR. Inside a symbol the REs come in the order of the plan, and each
RE carries its NL x QM LLRs in codeword order. DMRS and PTRS REs are not
sent. The job's LLRs are descrambled with the Gold sequence of 38.211, 5.2.1,
``c_init = RNTI x 2^15 + NID``: LLR ``i`` of the job, counting every LLR of
every symbol, is negated when ``c(i)`` is 1, unless BYPASS is set.

A job opens only on a beat with ``tuser[1]`` set, and takes the next
descriptor in ring order. The block holds ``tready`` low on a job-start beat
until that descriptor has been fetched. Framing is checked against the plan.

==================================================  =============================================================
case                                                outcome
==================================================  =============================================================
beat without a job-start mark while no job is open  accepted and dropped, counted in STAT_FRAME_ERR
``tuser[0]`` or ``tkeep`` disagrees with the plan   FRAME error, the plan's counts are used
``tlast`` before the planned end                    rest of the job is zero LLRs (erasures), FRAME error
planned end reached without ``tlast``               job ends, beats dropped up to the next job-start mark, FRAME error
job-start mark inside an open job                   rest of the job is erasures, FRAME error, the beat opens the next job
rejected job                                        its beats are dropped up to ``tlast`` or the next job-start mark
==================================================  =============================================================

Because only a marked beat opens a job, leftover beats of an aborted job, for
example after a quiesce and reset while the stream partner kept its data, are
dropped and never shift later jobs. During quiesce the stream is still
accepted and dropped.

UCI streams
-----------

Each of ``m_axis_ack``, ``m_axis_csi1`` and ``m_axis_csi2`` carries one packet
per code segment of its class, in ring order of jobs, and segment 0 before
segment 1. Value ``k`` of a packet sits in byte lane ``k mod 32`` of beat
``k div 32``, and ``tkeep`` marks the valid lanes of the last beat.

=============  =========================================================
tuser bits     meaning
=============  =========================================================
15:0           TAG of the job
16             segment index
17             ABORT, the packet was cut short by a quiesce
=============  =========================================================

A packet holds the recovered soft values of the code word before rate
matching: 1 value (c0) for a 1-bit payload, 3 values (c0, c1, c2) for a
2-bit payload, 32 values for the Reed-Muller code of 3 to 11 bits, and the N
values ``d_0`` to ``d_{N-1}`` of the polar code word for a segment of a
polar-coded payload. Each value is the exact sum of every LLR that folds onto
that position, saturated to [-127, 127]. Punctured polar positions are 0 and
shortened ones are +127. A class whose payload is 0 has no packet. A part-1
pass has no CSI part 2 packet. The HARQ-ACK class leaves within 64 cycles of
the LLR beat that carries the last LLR of its last HARQ-ACK RE being accepted, while ``m_axis_ack`` is
ready, whatever the readiness of the other streams.

Transport block stream
----------------------

``m_axis_tb`` carries one packet per job with UL-SCH (A > 0, not a part-1
pass, not rejected). The A bits come first, packed with the first bit in the
MSB of byte 0. Byte ``n`` of the packet sits in ``tdata[8 (n mod 8) + 7 : 8 (n
mod 8)]`` of beat ``n div 8``, and ``tkeep`` marks valid bytes on the last
data beat. Pad bits of a partial last byte are 0. A status beat follows with
``tuser[16]`` and ``tlast`` set, all of ``tkeep`` set and this status word in
``tdata``. The packet is sent whether or not the CRC passed.

=======  ==================================================================
bits     status word field
=======  ==================================================================
0        CRC_OK, the transport block CRC passed
1        ABORT, the packet was cut short by a quiesce
15:8     FAILED_CBS, code blocks whose CRC24B failed (for C = 1, 1 when the TB CRC failed)
23:16    C, code blocks
29:24    MAX_ITERS, most iterations any code block ran
39:32    EARLY_STOPS, code blocks that stopped on a clean syndrome or a passing CRC
55:40    ITER_SUM, iterations of all code blocks, saturating
63:56    DL_STOPS, code blocks stopped by the deadline backstop
=======  ==================================================================

A job with CBS gets C per-block status words between its data beats and its
status beat, one 64-bit beat per block in block order, with every ``tkeep``
bit set and ``tuser[16]`` clear. A job without CBS has none, and neither
has a packet cut short by a quiesce. The record of such a job counts CAPPED
and MIN_CAP over the blocks that reached the TB stream (MIN_CAP is 0 when none
did) and judges LATE at the transfer of the closing beat.

=======  ==================================================================
bits     per-block status word field
=======  ==================================================================
0        CRC_OK, the block's CRC24B passed (for C = 1, the TB CRC)
2:1      STOP, 0 iteration limit or cap, 1 syndrome, 2 CRC, 3 deadline
8:3      ITERS, iterations the block ran
14:9     CAP, the cap granted to the block (ITER_LIMIT without GOV)
31:16    DURATION, cycles from ``t`` to the stop decision
63:32    ``t``, TIME in the first cycle of the block's APP load
=======  ==================================================================

``tuser[15:0]`` carries the TAG on every beat and ``tuser[17]`` the ABORT
flag on the beat that closes an aborted packet.

``tid`` is 0 for the packet of a job without URGENT, or one served without
preemption, and 1 for the packet of an URGENT job. The packets of the two
TIDs may interleave beat by beat, and each TID's packets are whole and in
ring order. Without URGENT jobs ``tid`` is always 0 and packets never
interleave.

Soft output stream
------------------

A job with SOFT and a TB packet gets one packet on ``m_axis_soft`` per code
block, in block order, with the a-posteriori value of every non-filler
position of the block's circular buffer. The packet has the layout of the
8-bit HARQ image (HARQ soft buffer): value ``32 L + i`` of the ``Ncb - F``
values sits in ``tdata[8 i + 7:8 i]`` of beat ``L``, values past ``Ncb - F``
in the last beat are 0, and the packet has ``ceil((Ncb - F) / 32)`` beats.
Each value is the block's APP value at the position, saturated to
[-127, 127], positive for bit 0. A job without SOFT, a UCI-only job, a
part-1 pass and a rejected job send no soft packet.

The APP value is taken when the engine stops the block. Its decode may then
already have written part of the next iteration, so the values hold every
write up to two cycles before the stop decision, including writes of the
iteration after the one that stopped the block, as the engine chapter states
exactly under "Soft output". A sign may therefore differ from the decoded
block: after a CRC stop the TB stream carries the snapshot that passed,
one iteration older than the soft values, and after a syndrome stop a write
of the next iteration can still move a value across zero.

=========================  ===============================================
``tuser`` bits             field
=========================  ===============================================
15:0                       TAG
23:16                      CB, the block index
24                         LAST_CB, the job's last block
25                         ABORT, the packet was cut short by a quiesce
=========================  ===============================================

``tuser`` is the same on every beat of a packet except ABORT, which is set
only on the beat that closes an aborted packet. Soft packets leave in the
order in which blocks retire, which is the order of the TB stream. Their
timing against the TB stream is free. A job's completion record waits for
the transfer of the last beat of its last soft packet.

The two streams do not wait for each other inside the block. The code block
scheduler keeps a queue of its own of the blocks with SOFT, in the order in
which it hands blocks to the engines, and pulls each soft packet from the
engine that holds it. A block can therefore retire on the TB stream while
its soft packet, or an older one, still waits for ``m_axis_soft``, and a soft
packet can leave before the TB packet of its job has started. ``tvalid``,
``tdata``, ``tuser`` and ``tlast`` come from registers and are held while
``tready`` is low. Blocks without SOFT never wait for the soft stream.

STAT_SOFT counts a packet when its last beat is transferred without ABORT.
A job with SOFT that was cut or lost a packet to a quiesce gets its
completion record with ABORT, like any job that a quiesce ends.

Output backpressure
-------------------

The four output streams are fed from one LLR input. A stream whose partner
holds ``tready`` low stops the unit behind it and keeps its jobs from
completing. Once that unit's buffers, the queues in front of it or the 16 job
slots are full, the block holds ``s_axis_llr_tready`` low. The other streams
then get no values from LLRs that have not yet been accepted, so one stalled
stream holds back every stream in time. Values from LLRs that were accepted
are not held back by another stream. In particular the HARQ-ACK bound of the
UCI streams, counted from the acceptance of the beat that carries the last
HARQ-ACK RE, holds whatever the readiness of ``m_axis_csi1``,
``m_axis_csi2`` and ``m_axis_tb``. A full completion FIFO holds back the
outputs in the same way (see Completion records). Every stream partner must
therefore keep taking beats for the block to make progress.

A held ``m_axis_soft`` first stops the engines. Each engine keeps one packet
in its soft buffer, and while that packet has not left, the engine cannot
start the soft copy of its next block with SOFT, so that block and the
blocks behind it on the same engine wait there (the engine chapter gives the
point). Blocks already decoded, and blocks without SOFT ahead of the waiting
one, still retire on the TB stream. From the engines back the stall is that
of a held ``m_axis_tb``: the engines' command queues and channel buffers
fill, the scheduler hands out no more blocks, the HARQ manager's line stream
and the UL-SCH rate recovery stop, and the input stops once their places in
the table below or the job slots are full. The slots fill sooner, because
the record of a job with SOFT waits for its last soft packet. Jobs without
SOFT behind the held one wait with it, because blocks go to the engines and
retire in block order. The soft output itself holds at most 2 beats. The UCI
streams are fed from accepted LLRs and never wait for the engines, so the
HARQ-ACK bound of 64 cycles holds whatever the readiness of
``m_axis_soft``, as it does for ``m_axis_tb``.

The input stops within a bound that the job slots give. While a partner
holds ``tready`` low, let job ``k`` be the oldest job in ring order with a
packet on that stream still to leave. Job ``k`` cannot complete, and because
records are written in ring order, no later job can either. Jobs ``k`` to
``k + 15`` can therefore hold every slot, the descriptor of job ``k + 16`` is
not fetched, and the block holds ``s_axis_llr_tready`` low on the job-start
beat of job ``k + 16`` at the latest. For example, when ``m_axis_tb`` stops
while the TB packet of job 1 waits, the beats of jobs 1 to 16 may still be
taken, but not the first beat of job 17.

The buffers of the units between the input and the stopped stream give a
tighter bound. Their sizes are stated in the unit chapters in groups, lines,
code blocks and segments, so the bound in LLR beats depends on each job's
plan and rate matching. We fill the places in stream order, from the stopped
output back to the input, with what is left of job ``k``'s packet first and
then the data of the later jobs, each place taking as much as its size
allows. A place that holds whole blocks or segments holds one of them even
when part of it has moved on. The beats that may then be taken are those up
to the last LLR that fits.

When ``m_axis_tb`` stops, the UCI streams go on and the UL-SCH data fills
these places:

=====================================================  ====================================  ==========================
place                                                  size                                  chapter
=====================================================  ====================================  ==========================
output queue, word register, accumulator, pack, input  4 + 1 + 1 + 1 + 1 words of 64 bits    CRC and desegmentation
skid buffer in front of ``dec``                        2 beats                               Code block scheduler
output buffer, APP memory, channel buffer              3 blocks per engine                   LDPC engine
input register, combine stages and engine queue        2 + 4 lines                           HARQ buffer manager
output queue                                           4 lines                               UL-SCH rate recovery
code-block buffers                                     2 blocks                              UL-SCH rate recovery
transposition halves                                   3 halves of ``16 Qm`` LLRs            UL-SCH rate recovery
input slice                                            2 groups                              UL-SCH rate recovery
credits of the UL-SCH queue (with the beat queue)      8 beats                               UCI demultiplexer
=====================================================  ====================================  ==========================

A block takes ``(K' - 24) / 64`` words of the first two rows (``K' / 64``
for C = 1), its NLINES in the line rows, and one entry of a block row. The
halves hold only a block that has no code-block buffer, and a group is
written into them whole, so the input can take the beat that carries the last
LLR that the halves hold and then 10 more beats that carry UL-SCH LLRs. No
beat accepted by the ingest waits outside the credits.

When ``m_axis_soft`` stops, the TB and UCI streams go on, and the soft
packets and the blocks behind them fill these places:

=====================================================  ====================================  ==========================
place                                                  size                                  chapter
=====================================================  ====================================  ==========================
output slice of the soft output                        2 lines                               Code block scheduler
packer output FIFO                                     8 lines per engine                    LDPC engine
soft buffer                                            1 block per engine                    LDPC engine
APP memory, block waiting in the output state          1 block per engine                    LDPC engine
channel buffer                                         1 block per engine                    LDPC engine
input register, combine stages and engine queue        2 + 4 lines                           HARQ buffer manager
output queue                                           4 lines                               UL-SCH rate recovery
code-block buffers                                     2 blocks                              UL-SCH rate recovery
transposition halves                                   3 halves of ``16 Qm`` LLRs            UL-SCH rate recovery
input slice                                            2 groups                              UL-SCH rate recovery
credits of the UL-SCH queue (with the beat queue)      8 beats                               UCI demultiplexer
=====================================================  ====================================  ==========================

The packer runs ahead only on the credits of its FIFO, so the engine whose
packet is at the head of the soft order keeps that block in its soft buffer
until all but at most 10 of its lines (the FIFO and the slice) have been
packed, and only then copies its next block in. Every other engine holds the
packet that waits behind the head in its soft buffer, with the first 8 lines
of it in the FIFO. The CRC unit and the scheduler's skid buffer hold none of
these blocks, because the blocks decoded before them retire on the TB
stream. A block takes one block place in an engine, whichever engine it
went to, and then the places of a held TB stream from the HARQ manager back.
The places are given for jobs that all have SOFT. A block without SOFT never
waits for a soft buffer, so it can leave an engine place while a block ahead
of it waits. For a job of several blocks we take the packet at the head to be
that of its last block, which gives the loosest bound.

For example, on the large build with 40 one-block jobs at BG2 Zc = 52
(E = 1,296, a packet of 78 lines), when ``m_axis_soft`` stops before the
first line of job 0's packet has left, the two engines hold job 0's block
and the blocks of jobs 1 to 5 in their five other block places, the line and
rate recovery places hold the blocks after them, and the input may take
beats up to 1,198 in all.

When a polar UCI stream stops, the UL-SCH path goes on and that class fills
these places of its UCI rate recovery:

=====================================================  ====================================  ==========================
place                                                  size                                  chapter
=====================================================  ====================================  ==========================
output slice and beat queue                            2 + 5 beats                           UCI rate recovery
segment buffers                                        2 segments                            UCI rate recovery
staging buffer                                         2 groups of 16 triangle columns       UCI rate recovery
order queue                                            4 jobs started                        UCI rate recovery
triangle ingest                                        1 group                               UCI rate recovery
input slice                                            2 groups                              UCI rate recovery
credits of the class queue (with the beat queue)       8 beats                               UCI demultiplexer
=====================================================  ====================================  ==========================

A segment's buffer is free only once its readout has ended, that is once all
but at most 7 of its packet's beats have left, and until then the segment
keeps it. The staging buffer takes the columns
of the next segment in stream order, column ``j`` with ``L_j`` LLRs, and a
segment of a job that cannot start because the order queue holds 4 jobs keeps
only the input slice and the credits.

When a UCI stream of a payload of 1 to 11 bits (small or Reed-Muller) stops,
its UCI rate recovery holds fewer places, because a fold packet is a single
beat that goes from the fold result queue to the output slice and never
passes the beat queue.

=====================================================  ====================================  ==========================
place                                                  size                                  chapter
=====================================================  ====================================  ==========================
output slice                                           2 beats                               UCI rate recovery
fold result queue, with the job in the accumulators    2 jobs                                UCI rate recovery
order queue                                            4 jobs started                        UCI rate recovery
input slice                                            2 groups                              UCI rate recovery
credits of the class queue (with the beat queue)       8 beats                               UCI demultiplexer
=====================================================  ====================================  ==========================

A fold job starts only when the result queue will have room for its result,
so the job in the accumulators counts against the two entries. An entry of
the order queue is freed when the job's packet has entered the output slice,
and a job with no payload of the class still takes one. A stream that mixes
fold and polar jobs fills the places of both tables in job order. In every
case the input takes no beat after the one that takes the last credit of the
held class.

The scheduler's output buffer, the input slices of the two rate recovery
units and the UCI output slice are each a register slice with a skid entry
(``pud_skid``), which holds at most 2 entries. The credits also count the beats in the ingest's two register stages,
because the ingest commits a beat only with a credit.

For example, take 40 jobs of one BG2 block at Zc = 52 (A = 400, K' = 416,
NLINES = 78, 1296 UL-SCH LLRs at Qm = 2, and a polar CSI part 2 of E = 482,
T = 31 and N = 256, so 8 beats a packet), 144 beats a job on the large build
and 274 on the small one. These are the places filled when ``m_axis_tb`` is
held.

==================================  =============================  =============================
place                               large build                    small build
==================================  =============================  =============================
job ``k``, beats to leave           job 1, 8 of 8                  job 0, 8 of 8
words of CRC and the skid buffer    8 of job 1, 2 of job 2         8 of job 0, 2 of job 1
engine blocks                       jobs 2 to 7                    jobs 1 to 3
lines                               10 of job 8                    10 of job 4
code-block buffers                  jobs 8 and 9                   jobs 4 and 5
halves, 96 LLRs                     job 10 up to its beat 35       job 6 up to its beat 67
slice and credits, 10 beats         job 10 up to its beat 45       job 6 up to its beat 77
LLR beats that may be taken         1,486                          1,722
bound of the job slots              2,448                          4,384
==================================  =============================  =============================

These are the places filled when ``m_axis_csi2`` is held.

==================================  =============================  =============================
place                               large build                    small build
==================================  =============================  =============================
job ``k``, beats to leave           job 3, 8 of 8                  job 1, 2 of 8
output slice and beat queue         7 of job 3                     2 of job 1, 5 of job 2
segment buffers                     jobs 3 and 4                   jobs 2 and 3
staging buffer                      all 31 columns of job 5        all 31 columns of job 4
order queue                         jobs 3 to 6                    jobs 2 to 5
triangle ingest, slice, credits     11 beats of job 6, to beat 27  11 beats of job 5, to beat 42
LLR beats that may be taken         892                            1,413
bound of the job slots              2,736                          4,658
==================================  =============================  =============================

HARQ soft buffer
----------------

Each code block of a job has a region at ``HARQ_BASE + PROCESS x PROC_STRIDE
+ r x 25600`` bytes, where ``r`` is the block index. The region holds the
``Ncb - F`` values of the circular buffer that are not filler bits, in
circular-buffer order, 32 to a 256-bit line. Value ``32 L + i`` sits in bits
``8 i + 7`` to ``8 i`` of line ``L``. Values past ``Ncb - F`` in the last line
are written as 0. Software must give every UE and process its own region and
must not change the region of a process while one of its jobs is in flight.

A job without COMBINE reads nothing and writes every line of every block with
the new values, where positions that the transmission did not reach are 0. A
job with COMBINE reads every line, adds the new values to the old ones with
saturation to [-127, 127], decodes the sum, and writes back the lines that the
transmission reached. Lines it did not reach keep their contents.

Lines move in bursts of 16, counted from the start of the region, so burst
``b`` of a block starts at byte ``512 b`` of its region and only the last
burst of a block can be shorter. Up to 32 reads are outstanding under
distinct IDs (0 to 31), and their responses may return in any order across
IDs. Each AR is raised at least as many cycles after the AR before it was
raised as that burst has beats, and only once the AR before it has been
accepted. Every write uses ID 0, so writes reach memory in the
order they were issued and their B responses return in that order. In a written burst of a
job with COMBINE, the lines that the transmission did not reach are sent with
every strobe off, and a burst with no line that it reached is not written.

A job with HARQ4 keeps 4-bit codes instead of 8-bit values. Block ``r`` of
the process then sits at ``HARQ_BASE + PROCESS x PROC_STRIDE + r x 12800``
bytes, and code ``64 L + i`` of the block sits in bits ``4 i + 3`` to ``4 i``
of line ``L``, so a block has ``ceil((Ncb - F) / 64)`` lines. Bit 3 of a code
is the sign (1 for negative) and bits 2 to 0 the magnitude index. Index 0 is
the value 0 and indices 1 to 7 are the magnitudes of the table below. A
negative zero is never written and reads as 0.

=====  ===  ===  ===  ===  ===  ===  ===
index  1    2    3    4    5    6    7
=====  ===  ===  ===  ===  ===  ===  ===
value  3    6    9    12   42   72   102
=====  ===  ===  ===  ===  ===  ===  ===

A value ``v`` is compressed to the level nearest to ``|v|``, with ties toward
the smaller magnitude, and to index 7 above 102, with the sign of ``v`` for a
non-zero index. A read code is expanded to its level, combined with the new
values with saturation to [-127, 127] as in 8-bit mode, and the sum goes to the
decoder and is compressed for the write-back. Codes past ``Ncb - F`` in the
last line are written as 0. When a block's last line holds only its lower
half (32 codes or fewer), the upper half goes out as codes 0 with the strobes
of the lower half. Bursts stay 16 lines long, counted from the start of the
region. In a burst of a job with COMBINE, a half line (32 codes, 16
strobes) that the transmission did not reach is sent with its strobes off,
and a burst with no half line that it reached is not written.
A combining job must use the format that wrote its region. A job that reads a
region in the other format gets wrong soft values, but no hang and no error
flag.

The block combines one line of 32 values a cycle in both formats, and a
job with COMBINE reads every memory line of each block. The new values of a
block collect in one of two code-block buffers while the block before is
combined, so a block keeps up with the LLR input when its input
(``E / LLR_LANES`` cycles) lasts at least as long as its combine. Given a
memory that returns one R beat and accepts one W beat in every cycle, the
combine of a block of NLINES lines of values takes NLINES cycles, and a
retransmission keeps up while E is at least ``(Ncb - F) / 2`` on the large
build and ``(Ncb - F) / 4`` on the small one. For example, at BG1 Zc = 384
(``Ncb - F`` = 25,344, 792 lines) the large build keeps up from E = 12,672.
Below the figure, a train of equal combining jobs back to back waits
``NLINES - E / LLR_LANES`` cycles for a code-block buffer in each job from
the third on, 264 cycles at E = 8,448.

A memory that returns or accepts a beat in only a share ``p`` of the cycles
stretches the combine of a block to ``M / p`` cycles when that is longer than
NLINES, where ``M`` is the number of memory lines that the block reads or
writes (NLINES in 8-bit storage, ``ceil(NLINES / 2)`` in 4-bit). At
``p`` = 0.7 an 8-bit block of 792 lines takes 1,132 cycles, so the large build
keeps up only from E = 18,112, and a train at E = 12,672 waits 340 cycles in
each job from the third on. The small build's input of 1,584 cycles at
E = 12,672 still keeps up. A 4-bit block of 792 lines reads 396 memory lines
in 566 cycles and stays at 792.

The figure holds for a memory that returns each read burst whole, in the
order of its AR, at a fixed latency of at most 400 cycles and one beat a
cycle, and, with ``p`` = 0.7, for the same memory ready on a fixed pattern of
7 cycles in 10. The reorder buffer holds 32 bursts of 16 lines, and the slot
of a burst is freed only once the burst has been combined, so at one line a
cycle an AR is raised about 495 cycles before the combine needs the first
line of its burst (about twice that in 4-bit storage, where a memory line
holds two lines of values). Such a memory returns every burst in that time.

A memory whose latency varies from burst to burst can return a burst later,
and that burst holds the combine. At the threshold, where the combine takes
as long as the input and the R channel runs at its rate (as at
E = ``(Ncb - F) / 2`` with a full-rate memory, or E = 18,112 at 70%), such a
memory stalls the input by its lateness, because neither runs faster than its
rate and the cycles are never made up. No stall bound is given there. Where
the input is longer, the late cycles come out of the margin.

Jobs that share a region behave as if each job's reads and writes happened in
ring order: a combining job always sees the write-back of every earlier job
on that region. An R or B beat whose ID has nothing outstanding is accepted,
dropped and counted in STAT_STRAY. An error response on R or B marks the job
with the HARQ_AXI flag, and an R beat with an error response is taken as a
line of zeros, while the other lines of its burst are used as they arrive.
A write whose B response is an error is not retried, and the block does not
know what the memory kept of it. Software must therefore treat the region of
that process as lost and start the process again with a new transmission
(COMBINE clear), as after an aborted job.

Completion records
------------------

When every LLR beat of a job has been taken, every output of the job has
left the block and, for a job with UL-SCH, the last write response of its
HARQ write-back has arrived, a 4-word record is written to the completion
FIFO. A job without payload (A = 0 and no UCI) therefore gets its record
after its beats, with FRAME when they disagreed with the plan. A rejected
job does not wait for its beats, which are drained without a check.
Records leave in ring order, except that a complete URGENT job is written ahead of older jobs that are not complete
(see the preemption chapter), so software matches records by RING_INDEX. A record therefore always
holds every HARQ_AXI error of its job. The FIFO holds 16 records. While it is
full no further job completes, and the outputs of later jobs wait, so no
record is lost. Software reads COMP_DATA0 to COMP_DATA3 and then writes
COMP_POP. A read of COMP_DATA while COMP_POP is written in the same cycle
returns the record before the pop.

=====  ======  =================================================================
word   bits    field
=====  ======  =================================================================
0      15:0    TAG
0      23:16   error flags: [0] DESC, [1] FRAME, [2] HARQ_AXI, [3] DESC_AXI, [4] ABORT
0      24      TB_CRC_OK
0      25      TB_PRESENT, a TB packet was sent
0      26      PART1, the job was a part-1 pass
0      27      PREEMPTED, a code block of the job was parked
0      28      NO_PREEMPT, an URGENT job was served without preemption
1      7:0     C
1      15:8    FAILED_CBS
1      21:16   MAX_ITERS
1      31:24   EARLY_STOPS
2      15:0    ITER_SUM
3      15:0    RING_INDEX, the ring slot the job's descriptor was read from
3      23:16   CAPPED, governed code blocks whose cap was below ITER_LIMIT
3      29:24   MIN_CAP, the smallest cap granted, 0 when no block was governed
3      30      LATE, a governed job's TB status beat left after DEADLINE
3      31      reserved, 0
=====  ======  =================================================================

A record whose job sent no TB packet (a UCI-only job, a part-1 pass, a
rejected job, or a job aborted before its TB packet started) has C,
FAILED_CBS, MAX_ITERS, EARLY_STOPS, ITER_SUM and TB_CRC_OK at 0.

Preemption latency
------------------

An URGENT job U that follows a long job L on the ring and on the LLR stream,
and is served with preemption, leaves its TB status beat within

::

    T_in + 2 T_blk + T_alone

cycles of the RING_TAIL write that posts it. T_in is L's input at the rate
that its write-back allows, the sum over its blocks of ``max(ceil(E /
LLR_LANES), NLINES)``. T_blk is one block of L at its limit, ``T_LOAD +
ITER_LIMIT x T_ITER`` with T_ITER of the block's row count (`Iteration
timing`_), and T_alone is U's own latency on an idle block. U's completion
record enters the FIFO within the HARQ write latency of that beat. The bound
assumes an LLR stream without gaps and a HARQ memory that takes a beat every
cycle, since T_in counts one line a cycle.

We measure the bound on the target case of ``make test-top_preempt`` at seed
7. L is a new transmission of 16 BG1 blocks at Zc = 384, 16QAM on two
layers, E of 16,920 or 16,928 (25 rows), ITER_LIMIT 25 at an Es/N0 of -2 dB,
so every block runs to the limit. U is one block of the same size at 15 dB.
T_alone comes from a copy of U run alone just before, and L and U are then
posted together. Every output stream is always ready, and the HARQ memory
answers within 400 cycles. The same three jobs without URGENT give the
last column.

=====  ======  =====  =======  ======  ===========================  ==================  ============================
build  T_in    T_blk  T_alone  bound   U with URGENT (margin)       U's record          U without URGENT (miss)
=====  ======  =====  =======  ======  ===========================  ==================  ============================
large  16,928  5,685  2,640    30,938  20,450 (10,488, 1.84 T_blk)  4 cycles after it   48,747 (17,783, 3.13 T_blk)
small  33,852  5,685  3,731    48,953  37,605 (11,348, 2.00 T_blk)  4 cycles after it   94,227 (45,248, 7.96 T_blk)
=====  ======  =====  =======  ======  ===========================  ==================  ============================

Latencies are in cycles from the post. In the runs with URGENT, 13 of L's
16 blocks parked on the large build and 14 on the small one. The run
without URGENT has its own T_alone (2,666 and 3,757 cycles), because the
descriptor memory's latency is drawn again.

The bound rests on these HARQ rates while blocks park and resume. A parked
block is combined and written back at one line a cycle like any block, and a
parked HARQ4 block also writes its 8-bit copy to the park ring, so it writes
one and a half lines for every line of input. While any block is parked or
not yet resumed, or an URGENT job waits for its blocks to go out, combine
reads and resume reads each have 16 read IDs and 256 lines of the reorder
buffer, so against 400 cycles of read latency each runs at about 0.64 lines
a cycle, half the whole buffer's rate, for a memory that returns a beat a
cycle. A slower memory scales both by its rate. ``make test-harq_park_big``
measures the resume stream, once the input has ended, at 0.602 lines a cycle
at seed 7 and 0.605 at seed 1 (limit 0.55). With nothing parked and no
URGENT job waiting, combines use all 32 IDs as before.

Slot-deadline governor
----------------------

A job with GOV has every code block's iterations capped so that its TB can
leave before DEADLINE. Times are compared as signed 32-bit differences, so
``x`` is after ``y`` when ``x - y``, taken modulo 2^32 as a signed number, is
above 0. This holds across the wrap of TIME for deadlines up to 2^31 - 1
cycles ahead.

A block's cap is decided when its engine starts decoding it, in the first
cycle of its APP load. The engine takes ``t``, the value of TIME in that
cycle, and grants block ``r`` of a job with ``C`` blocks the cap

::

    n   = ceil((C - r) / ENGINES)
    q   = floor((DEADLINE - t - T_TAIL - n x T_LOAD) / (n x T_ITER))
    cap = min(max(q, MIN_ITER), ITER_LIMIT)

where the numerator is the signed 32-bit difference and a negative numerator
gives MIN_ITER. The cap replaces ITER_LIMIT for that block, and early stop
works as before. A block without GOV has the cap ITER_LIMIT.

The numerator wraps when DEADLINE lies more than
``2^31 - T_TAIL - n x T_LOAD`` cycles behind ``t``, and the block then gets
ITER_LIMIT, so software must keep every DEADLINE of a governed job closer
than that to TIME.

=======  =====  =====  ===============================================================
name     large  small  meaning
=======  =====  =====  ===============================================================
T_LOAD   160    160    a block's load and decision overhead, in cycles
T_TAIL   320    200    from a block's decision to the TB status beat, TB stream ready
=======  =====  =====  ===============================================================

T_TAIL covers the output of the last block of a TB and, on the large build,
of a second block that its engine decided at about the same time. At BG1
Zc = 384 two blocks hand 264 data beats to the TB stream, and the CBS words
and the status beat follow them.

T_ITER is the block's iteration length in cycles. An iteration of a block
takes exactly T_ITER cycles, and iteration ``i`` (counted from 0) of a block
is decided at ``t + T_DEC + i x T_ITER``. Both depend on the base graph and
the block's active row count alone, as the table under `Iteration timing`_
gives. The blocks of a job can differ in their row count when the job has two
values of E, and each block then uses its own T_ITER in both formulas.

**Backstop.** A governed block also stops at the first decision of an
iteration at which it has run at least MIN_ITER iterations and TIME is not
before

::

    DEADLINE - T_TAIL - (n - 1) x (T_LOAD + MIN_ITER x T_ITER)

which is the latest end that still leaves the job's later blocks on this
engine their MIN_ITER. The rules of a decision are taken in this order:
syndrome, CRC, the cap or ITER_LIMIT, the backstop. The first that holds gives
the stop reason.

**Where blocks go.** An ungoverned block goes to the engine whose channel
buffer frees first, as in release 1.0. A governed block goes to the engine
that will start it first, judged from the caps or limits and the progress of
the blocks that each engine holds.

**Outcome.** A governed job is LATE when its TB status beat is transferred
after DEADLINE, judged by TIME in the cycle of that transfer. The HARQ write
responses that the completion record waits for do not count. A governed job
without a TB packet (UCI-only or a part-1 pass) is never LATE. The completion
record and the statistics give LATE, CAPPED, MIN_CAP and the deadline stops,
and a job with CBS gets each block's stop reason, iterations, cap, ``t`` and
DURATION in its TB packet. The early-stop counts (EARLY_STOPS, STAT_EARLY_STOP)
count the syndrome and CRC reasons only.

Iteration timing
~~~~~~~~~~~~~~~~

T_ITER and T_DEC in cycles, by base graph and the active row count of the
block (every row of the graph for a job with COMBINE).

.. include:: iteration_timing.rst

Interrupts
----------

``irq`` is high while any bit of IRQ_STATUS AND IRQ_ENABLE is set.
COMPLETION is set when a record enters the FIFO, ERROR when a record with any
error flag enters it, STRAY when a stray R or B beat is dropped, and QUIESCED
when a quiesce completes. Software clears a bit by writing 1 to it. If an
event and a clearing write meet in one cycle, the bit stays set.

Quiesce and reset
-----------------

AXI has no abort, so software quiesces the block before a reset. Setting
CTRL.QUIESCE stops descriptor fetches and new HARQ requests (AR and AW).
No AR or AW is raised later than the cycle after the one in which the write
takes effect, and one already raised is held until it is accepted.
Jobs already fetched still move through the block, so that every queue
empties. The quiesce does not wait for the LLR stream: beats that arrive
during it are accepted and dropped, and a job whose beats have not all
arrived completes with ABORT. UCI packets that have not started are
dropped, and code blocks not yet given to an engine are dropped. The HARQ
manager still takes every line. A burst whose read was issued combines as
usual, and one whose read was not issued combines with old values of 0.
Nothing more is written to the HARQ buffer. Write bursts whose address was
accepted finish with every strobe off, and R and B responses are drained
until nothing is outstanding. An open TB packet sends the 64-bit words already formed and closes with a
status beat that has ``tlast`` and the ABORT flag. On the
three UCI streams and on ``m_axis_soft`` the beats already in the output
register and its skid entry (at most 2) leave as they are, because a beat
presented with TVALID cannot change before it is taken, and the next beat of
an open packet closes it with ``tlast`` and ABORT. STATUS.QUIESCED is
then set. It waits until the closing beat of every cut packet has been
taken, so the stream partners must keep taking beats during a quiesce. Soft packets that have
not started are dropped, and the engines' soft buffers are still read out
and their lines dropped, so that every engine drains. It also waits until the record of every job in
flight has entered the completion FIFO. While the FIFO holds 16 records and
jobs are still in flight, the quiesce does not finish until software pops
records, so software must keep popping during a quiesce.

The record of a job carries ABORT exactly when the quiesce changed what the
job sent or wrote:

- its LLR beats had not all been taken when the quiesce took effect, so the
  rest became erasures,
- one of its UCI packets was cut (closed with ``tlast`` and ABORT) or was
  dropped before it started,
- its TB packet was closed with the ABORT status beat,
- one of its code blocks retired in the HARQ manager after the quiesce took
  effect, so its write-back may be incomplete,
- or its record was written by the quiesce before every part of the job had
  reported, which is the case for a job whose soft packet was cut or dropped
  and for a job whose blocks were parked or dropped.

Every other record is unchanged by the quiesce. For example, take a UCI-only
job with a 300-bit HARQ-ACK payload whose beats have all been accepted. When
CTRL.QUIESCE is written before its packet has started, the packet is dropped
and the record has ABORT. When the packet's last beat has already entered
the output register or its skid entry, the packet leaves whole and the
record has no error flag.

After a quiesce the block must be reset before it runs jobs again. Clearing
CTRL.QUIESCE without a reset does not resume normal operation, because units
keep the state of the aborted jobs (the HARQ prefetch, for example, no
longer matches the combine), and the outcome of later jobs is undefined. The
HARQ regions of the aborted jobs hold undefined values, so software starts
each of their processes again with a new transmission.

A reset of the block alone is safe after a quiesce. Without one it is allowed
only when the interconnect and the stream partners are reset together with
the block, because a late R beat of a read from before the reset cannot be
told apart from the response to a new read with the same ID. After reset the
registers hold their reset values (CTRL = 0, the ring registers 0, the FIFO
empty, the counters 0). Every port may be offered a transfer from the first
cycle after the reset. No soft beat is offered and no soft line is taken
while ``rst_n`` is low, and soft packets of blocks in the engines at the
reset are lost with them. LLR beats up to the next job-start mark are accepted,
dropped and counted in STAT_FRAME_ERR, and the first job opens on that mark.
R and B beats whose ID has nothing outstanding are dropped and counted as
strays.

Where requests meet
-------------------

===============================================  ================================================================
meeting                                          outcome
===============================================  ================================================================
a register read and a write in one cycle         the read returns the value before the write
RING_TAIL written while fetches are outstanding  they complete; the new tail is used for the next decision
RING_HEAD reaches RING_SIZE                      the next fetch reads descriptor 0
RING_SIZE written while enabled or not idle      ignored, OKAY response
RING_SIZE written while disabled and idle        RING_HEAD and RING_TAIL become 0, the ring is empty
CTRL.ENABLE set again after a clear              fetching resumes at descriptor RING_HEAD
write to a read-only or unmapped offset          ignored, OKAY response, no side effect
COMP_POP with an empty FIFO                      ignored
a record enters the FIFO while COMP_POP pops     both happen; COMP_LEVEL is unchanged
a job completes while the FIFO holds 16 records  it waits for a pop; COMP_LEVEL and STAT_JOBS stay at 16 and no record is lost
STAT_CLEAR while a counter increments            the counter reads 0 afterwards
CTRL.ENABLE cleared during fetches               they complete and their jobs run; no further fetch
two jobs on one HARQ region                      ring order: a read is issued only after the last B response of every older job's write to the region
R or B beat with nothing outstanding             accepted, dropped and counted in STAT_STRAY, also when offered from the first cycle after a reset
quiesce while the LLR stream has stopped         the quiesce completes; the rest of the open job is dropped after the reset
quiesce while an output stream is stalled        STATUS.QUIESCED waits until the stream takes the closing beat of its cut packet
quiesce while the FIFO is full, jobs in flight   STATUS.QUIESCED waits until software pops records and the jobs behind them complete
one output stream stalled                        the LLR input stalls once its queues or the job slots fill; values of accepted LLRs still leave on the other streams
TIME written in the cycle of a time stamp        the stamp gets the count before the write
TIME written while governed blocks decode        caps already granted stay; the backstop and LATE use the new count from the next cycle
UCI, TB and completion of one job                free order between streams; each stream is in ring order
TB and soft packets of one block                 free order; each stream is in retire order
``m_axis_soft`` held while blocks retire         blocks without SOFT and blocks ahead retire; each engine stops at its next block with SOFT
quiesce with a UCI or soft packet open           at most 2 more beats, then a closing beat with ``tlast`` and ABORT; later packets dropped
===============================================  ================================================================
