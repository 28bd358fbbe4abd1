Architecture
============

Obihiro-PUSCH takes PUSCH jobs off a descriptor ring, reads each job's soft
bits from the LLR stream and returns three UCI streams, a decoded transport
block with its CRC status, and a completion record. Every unit runs on one
clock (``clk``) with one synchronous active-low reset (``rst_n``). Jobs move
through the units in ring order and every output leaves in ring order. Code
blocks of one job may finish out of order on different engines, but they
retire in order.

.. code-block:: text

    descriptor ring --> [pud_frontend] --job and block records--> every unit
    LLR stream --> [pud_ingest] --> [pud_uci_demux] --> [pud_uci_rr x3] --> UCI streams
                                          |
                                          +--> [pud_ulsch_rr] --> [pud_harq] <--> HARQ memory
                                                                      |
                                    [pud_cb_sched] --> [pud_ldpc_engine x ENGINES]
                                          |  in-order retirement
                                    [pud_crc_deseg] --> TB stream
    [pud_regs] <--> AXI4-Lite, completion FIFO, statistics, interrupt

Builds
------

One RTL tree gives both builds. The file lists ``rtl/pud_large.f`` and
``rtl/pud_small.f`` differ only in the ``PUD_SMALL`` define, which sets the
top-level parameter defaults in ``pud_defs.vh``.

============  =====  =====  ======================================
parameter     large  small  meaning
============  =====  =====  ======================================
ENGINES       2      1      layered decoder engines
LLR_LANES     16     8      8-bit LLRs per input beat
Z_LANES       384    384    lanes per engine
UCI_LANES     32     32     8-bit soft values per UCI output beat
============  =====  =====  ======================================

Internal interfaces
-------------------

Every internal transfer uses a valid/ready handshake with the AXI4-Stream
rules: valid is never asserted in reset, and once asserted it is held with
stable data until ready. Records are packed vectors whose fields are named in
``rtl/include/pud_defs.vh``. Record queues carry one record per job or per
code block in ring order, so no unit matches jobs by tag.

==========  ==========================  ====================================  ==============================================
name        from, to                    payload                               count
==========  ==========================  ====================================  ==============================================
ijob        frontend, ingest            ``PUD_IJOB``                          one per job, rejected jobs with DRAIN set
srec        frontend, ingest            ``PUD_SREC``                          NSYM per accepted job, LAST on the last one
ujob        frontend, each uci_rr       ``PUD_UJOB``                          one per accepted job and class
ljob        frontend, ulsch_rr          ``PUD_LJOB``                          one per job that carries UL-SCH
hblk        frontend, harq              ``PUD_HBLK``                          one per code block
ecmd        frontend, cb_sched, engine  ``PUD_ECMD``                          one per code block
uci class   uci_demux, uci_rr           LLRs, scrambling bits, count, last    the class's G LLRs of each job
ulsch       uci_demux, ulsch_rr         LLRs, count, last                     the job's G_ULSCH LLRs
cbl         ulsch_rr, harq              one 256-bit line, touched flag, last  NLINES lines per code block, in line order
ld          harq, cb_sched, engine      one 256-bit line, last                NLINES combined lines per code block
dec         engine, cb_sched, crc       64 decoded bits, last, ``PUD_DHDR``   ceil(K'/64) beats per code block
==========  ==========================  ====================================  ==============================================

LLR groups on the uci class and ulsch streams are packed from lane 0, and the
count gives the number of valid lanes (1 to ``LLR_LANES``). The last flag marks
the job's final group for that class. Lines on cbl and ld hold 32 values of
the non-filler circular buffer, value ``32 L + i`` of line ``L`` in bits
``8 i + 7`` to ``8 i``. Decoded bits on dec hold bit ``64 b + i`` of the code
block (K' bits, filler bits removed) in bit ``i`` of beat ``b``.

Units report to ``pud_regs`` with single-cycle events that carry the job slot:
error flags (``PUD_ERR_*``) from the front end, ingest and HARQ manager, done
events from each UCI rate recovery, and the TB status word from CRC and
desegmentation. ``pud_regs`` assembles the completion record once every part
of the job has reported, and the front end frees the slot when the record is
written. ``pud_regs`` drives one quiesce level to every unit, and every unit
returns an idle level.
