# Obihiro-PUSCH

Obihiro-PUSCH is a 5G NR PUSCH decoder IP block in Verilog-2005. It takes
descriptor-driven jobs, descrambles the LLR stream, separates HARQ-ACK, CSI
part 1, CSI part 2 and UL-SCH, rate-recovers each stream, soft-combines
retransmissions in an external HARQ buffer over AXI, decodes LDPC base graphs
1 and 2 at every lifting size on 384-lane layered engines, and returns the
transport block with its CRC status. The large build has two engines and a
16-LLR ingest, for a macro-cell baseband SoC. The small build has one engine
and an 8-LLR ingest, for a small-cell SoC.

```
 descriptor ring --> [front end] --job and block records--> every unit
 LLR stream --> [ingest + descrambler] --> [UCI demux] --> [UCI rate recovery x3] --> HARQ-ACK, CSI1, CSI2 streams
                                               |
                                               +--> [UL-SCH rate recovery] --> [HARQ manager] <--> AXI4 HARQ memory
                                                                                    |
                                  [code block scheduler] --> [layered LDPC engine x1 or x2]
                                               |  in-order retirement
                                  [CRC + desegmentation] --> TB stream
 [registers, completion FIFO, statistics, interrupt] <--> AXI4-Lite
```

## Features

- AXI4-Lite registers, an AXI4 descriptor ring of 512-byte descriptors with
  16 jobs queued and up to 16 descriptor reads outstanding, and a per-symbol
  UCI plan written by L1 software.
- AXI4-Stream LLR input (16 or 8 LLRs per beat) with jump-ahead Gold
  sequence descrambling and framing checks against the plan.
- UCI demultiplexing by 38.212, 6.2.7, with HARQ-ACK puncturing of reserved
  REs, two hops, UCI-only jobs and a part-1 pass.
- UCI rate recovery for small block codes, Reed-Muller and polar codes, one
  output stream per class.
- UL-SCH rate recovery with filler-free circular buffers, HARQ combining over a
  256-bit AXI4 master with 32 reads outstanding and ordered hazards.
- Layered offset min-sum LDPC engines with compressed check messages, early
  stop on syndrome or CRC, and in-order retirement.
- CRC24B per code block, CRC24A or CRC16 per transport block, and packed
  transport block output with a status word.
- Per-job descriptor options added after release 1.0, each off by default,
  so that a job without them runs exactly as in release 1.0:
  - HARQ4, 4-bit compressed HARQ storage (sign and a 3-bit index into a
    fixed companding table), which halves the HARQ memory and its traffic;
  - GOV, a slot-deadline iteration governor that caps each code block's
    iterations from a free-running TIME register, a DEADLINE and a floor
    MIN_ITER, with a deadline backstop;
  - CBS, a status word per code block in the TB packet (CRC result, stop
    reason, iterations, cap, time stamp and decode time);
  - SOFT, soft outputs for iterative receivers: the a-posteriori value of
    every non-filler circular-buffer position of each code block, saturated
    to 8 bits in the layout of the HARQ image, on a new 256-bit stream
    `m_axis_soft` in retire order;
  - URGENT, preemption at code-block boundaries: an URGENT job overtakes
    earlier jobs at the engines. Blocks of earlier jobs park (combined and
    written back to their HARQ region, and for HARQ4 also to a park ring that
    software provides) and resume from memory once the URGENT job's blocks
    are out. The TB stream carries the two kinds of job's packets interleaved
    by `m_axis_tb_tid`, completion records may overtake, and three counters
    and two record flags show what happened.
- Every completion record carries the ring index of its descriptor.

## Using it

```
python3 model/pusch.py --bg 1 --zc 384 --qm 8 --layers 4 --rv 2 --ack 4 --csi1 12 --csi2 40 --snr 9.5 --seed 7 --out vec/
make test BUILD=large SEED=7 VEC=vec/
make test BUILD=large SEED=7
make lint elab formal
make ber BG=2 ZC=52
make ber-harq BG=2 ZC=52
make trace-release
make synth BUILD=large
make model
```

The first two lines write a job's vectors and run the top-level testbench on
them, with the same checks as the top-level tests. At that SNR the example's
transport block fails its CRC, as the model says it must. Without `VEC`,
`make test` runs every unit and top-level test of the build. `python3
model/pusch.py --random N` writes a run of N jobs drawn at random over the
whole parameter range, and `--axi-errors` adds AXI error responses to it.
`make ber` takes `BLOCKS=N` for a short trial run, and `make ber-harq` gives
the loss of 4-bit against 8-bit HARQ storage after combining. `make
trace-release` compares every port transfer of eight top-level tests on both
builds with the release 1.0 RTL, taken from the repository history, and with
`TRACE_RELEASE=<commit> TRACE_EXACT=1` those of seventeen tests with any
commit, in every field. `make equiv-<unit> EQUIV_BASE=<commit>` compares a
unit's ports with the same unit at another commit. `make model` needs
Debian's `rumur` package, and `make synth` of the large build takes about 2
minutes and 5.5 GB.

The model and its tests need Python 3 with NumPy, py3gpp 0.6.0 and pytest.
Lint needs Verilator and slang, and the proofs need SymbiYosys with Yosys and
the Yices and Bitwuzla solvers. The project is built and tested with
Verilator 5.052, slang 11.0.0, SymbiYosys 0.68, Yosys 0.69, Yices 2.7.0 and
Bitwuzla 0.8.2. The simulator, synthesis, router and equivalence tools
are listed in `tools/README.rst`. `make synth`, `make pnr` and `make gates`
take the ASAP7 platform from the OpenROAD flow scripts, so `FLOW_HOME` must
name the flow scripts' `flow` folder.

`make ci` runs lint, the design read, the proofs, the mutants, coverage, every
test on the large build and the tests that depend on the build on the small
one, side by side, and ends with a line of passed and failed checks.
`doc/verification.rst` says how it shares the job budget and what each of its
time cuts saved. From a fresh clone with an empty `HOME` on 8 cores the
closing `.ci/run` of this tree passed in 22.5 minutes (1,351 s, 423 passed,
0 failed), within the aim of half an hour. `.ci/run` installs make, python3-venv and the
shell tools that the rules call, puts numpy, py3gpp 0.6.0 and pytest into a
virtual environment in `build/venv`, and calls `make ci` with `PYTHON`
pointing at it. It installs none of the tools, which must already be on the
machine. `make pnr`, `make pnr-engine_lanes`, `make synth`, `make gates`,
`make trace-release` and `make equiv-<unit>` run outside CI. The tools that run each step are listed in `tools/README.rst`.

## Documents

The specification is in `doc/`: `interface.rst` (ports, registers, descriptor,
streams, HARQ memory, completion records, quiesce and reset),
`architecture.rst`, one chapter per unit, `model.rst` (the reference
model and its vectors), `design_review.rst` and
`verification.rst` (test plan, layout and synthesis results, known issues).

## Measured results

Every figure names the make target that measured it, on the large build at
seed 7 unless the row says otherwise. Targets are the requirements' figures.

| figure | target | measured | make target |
|---|---|---|---|
| decoded throughput, BG1 Zc=384, every row, 8 full iterations | 2.0 Gb/s at 400 MHz | 2.115 Gb/s (5.286 bits per cycle over the 8 TBs after the first of 9 jobs) | `make test-top_throughput` |
| decoded throughput with SOFT on every job, BG1 Zc=384, every row, 8 full iterations | 2.0 Gb/s at 400 MHz | 2.115 Gb/s, as without SOFT | `make test-top_throughput_soft` |
| SOFT rate with early stops, BG1 Zc=384 blocks of 9,828 LLRs that stop after two iterations | at most 794 soft port cycles a block (4.237 Gb/s of TB bits), the engine chapter's figure | 4.243 Gb/s | `make test-top_soft_rate` |
| slot-deadline governor, 6 jobs of two BG1 blocks whose decoding needs 1.5 times the time before their deadlines at ITER_LIMIT and 0.19 times at MIN_ITER | every governed TB status beat by its deadline, and the same train without GOV late | small: 0 of 6 late with GOV (smallest slack 82 cycles), 6 of 6 late without (-19,394). Large: 0 of 6 late with GOV (smallest slack 130 cycles), 6 of 6 late without (-11,436) | `make test-top_governor`, both builds |
| preemption, an URGENT job of one BG1 Zc=384 block behind a new transmission of 16 such blocks at ITER_LIMIT 25, from its post to its TB status beat | T_in + 2 T_blk + T_alone (interface chapter): 30,938 cycles (large), 48,953 (small) | 20,450 cycles (large), 37,605 (small), its record 4 cycles later; 48,747 and 94,227 without URGENT, which the test requires to miss by 3 T_blk (3.13 and 7.96 T_blk). Seed 1: 20,489 and 37,621; 48,753 and 94,308 | `make test-top_preempt`, both builds |
| read slots per iteration, every row active | 316 + 12 (BG1), 197 + 12 (BG2) | 324 (BG1), 206 (BG2) | `make test-engine` |
| soft packet of an engine, BG1 Zc=384, blocks that stop after one iteration, soft stream ready | none in the requirements; the engine chapter's packer rate: at most the lines plus 2 cycles from first line to last | at most 2 cycles over the lines (5 packets of 792 lines); packets 912 cycles apart, the pace of the channel lines | `make test-engine_soft_rate` |
| soft packer alone, Zc a multiple of 32 from 64 up, stream ready | the lines plus 2 cycles a packet | 31 packets, none over | `make test-engine_pack_rate` |
| engine decision cycles against the interface chapter's iteration timing | every decision at T_DEC + i T_ITER from the time stamp | exact for every row count of both graphs (164 decisions of 82 blocks) | `make test-engine_timing` |
| HARQ-ACK latency, N = 1024, T = 47, HARQ reads in flight | 64 cycles | 35 cycles (both builds) | `make test-top_ack_latency` |
| HARQ-ACK latency, 151-bit polar at pi/2-BPSK, one layer, E = 7089, HARQ reads in flight | 64 cycles | 56 cycles (large), 52 (small) | `make test-top_ack_latency_bpsk` |
| HARQ-ACK latency, polar payload of two segments (O = 1400, one layer, HARQ reads in flight) | 64 cycles | 63 cycles (large), 57 (small); the UCI rate recovery chapter's table gives the other two-segment sizes | `make test-top_ack_latency_2seg`, both builds |
| HARQ-ACK latency with the other output streams ready 5% of the time | 64 cycles | 35 cycles (both builds) | `make test-top_ack_backpressure` |
| HARQ-ACK latency over random job mixes, HARQ-ACK stream always ready | 64 cycles | worst 57 cycles (large), 52 (small), seeds 1 to 3, 48 jobs each | `make test-top_random_s1` to `_s3` |
| the same mixes with AXI error responses on descriptor reads and HARQ reads and writes | 64 cycles, every record and counter as the model | worst 57 cycles (large), 52 (small), seeds 1 and 2 | `make test-top_random_err_s1`, `_s2` |
| input stall of a retransmission at E = 12672 behind a new transmission, memory ready 100% and 70% of the time | 4 cycles (large), 1 (small): the keep-up figure plus the UL-SCH rate recovery's extra drain cycles, see `doc/verification.rst` | 0 cycles (both builds, both rates) | `make test-top_retx_stall`, `make test-top_retx_stall_mem70` |
| HARQ-ACK latency, N = 1024, T = 47, 4-bit HARQ reads in flight | 64 cycles | 35 cycles (both builds) | `make test-top_h4_ack_latency` |
| input stall of jobs 1 to 3 of four back-to-back 4-bit retransmissions, BG1 Zc=384, E = 12672 and E = 8448, memory ready 100% and 70% | 4, 4, 4 and 4, 268, 268 cycles (large), 1 each (small), from the keep-up figure, see `doc/verification.rst` | 0, 2, 1 and 0, 266, 265 cycles at both rates (large), 0, 0, 1 in every case (small) | `make test-top_h4_retx_train`, `make test-top_h4_retx_train_low` and their `_mem70` variants |
| the same train in 8-bit storage at E = 12672, memory returning each burst whole, in AR order, 400 cycles after its AR, ready 100% and a fixed 7 cycles in 10 (the memory the figure holds for) | 4, 4, 4 cycles at 100% and 4, 344, 344 at 70% (large), 1 each (small) | 0, 2, 1 at 100% and 0, 136, 230 at 70% (large), 0, 0, 1 at both rates (small); seed 1: 0, 2, 1 and 0, 135, 231 (large) | `make test-top_retx_train_fixed`, `make test-top_retx_train_fixed70`, both builds |
| the same train under the random memory (latency 1 to 400 cycles), at the threshold E = 12672 | no stall bound at the threshold for a memory whose latency varies (`doc/verification.rst`), every other check kept | 0, 2, 42 at 100% and 0, 245, 401 at 70% (large, seed 7), 0, 2, 31 and 0, 207, 295 (seed 1), 0, 0, 1 (small) | `make test-top_retx_train`, `make test-top_retx_train_mem70` |
| 8-bit and 4-bit trains under the random memory 5% above the threshold (E = 13392 and 19032) | the keep-up figure: 5 cycles (large, a short last group), 1 (small) | at most 2 cycles (large), 0, 0, 1 (small), seeds 7 and 1 | `make test-top_retx_train_margin`, `make test-top_h4_retx_train_margin` and their `_mem70` variants |
| LLR beats taken while `m_axis_soft` is held not ready, one-block SOFT jobs | the places of a held soft stream as the interface chapter adds them up: 1,198 beats (large), 1,448 (small) | 1,196 (large), 1,446 (small), seeds 7 and 1 | `make test-top_soft_stall` |
| LLR beats taken while `m_axis_tb` or `m_axis_csi2` is held not ready | the units' buffers as the interface chapter adds them up: 1,486 and 892 beats (large), 1,722 and 1,413 (small) | 1,484 and 892 (large), 1,720 and 1,413 (small) | `make test-top_stall_tb`, `make test-top_stall_csi2` |
| LLR beats taken while `m_axis_ack` (2-bit HARQ-ACK) or `m_axis_csi1` (8-bit Reed-Muller CSI part 1) is held not ready | the units' buffers, with the places of a 1 to 11-bit payload from the UCI rate recovery chapter: 1,024 and 1,088 beats (large), 1,667 and 1,665 (small) | 1,024 and 1,088 (large), 1,667 and 1,665 (small) | `make test-top_stall_ack2`, `make test-top_stall_csi1_rm` |
| HARQ-ACK latency of a 4-bit payload while `m_axis_csi1` is held for 20,000 cycles | 64 cycles | 12 cycles (both builds) | `make test-top_stall_csi1_rm` |
| front-end job rate, 40 short jobs at 400 cycles of descriptor latency | none stated (the test fails above 128 cycles a job) | 64.0 cycles a job | `make test-frontend_rate` |
| back-to-back short jobs at the LLR input, 400 cycles of descriptor latency | none stated (the test fails above 128 cycles a job) | 85.0 cycles a job (40 jobs) | `make test-top_short_jobs` |
| fixed-point loss at 10% BLER, BG1 Zc=384 rate 1/3 | 0.2 dB | 0.094 dB (95% interval 0.086 to 0.101) at seed 1, 0.091 dB (0.083 to 0.099) at seed 2; 1,000 blocks per point, 2,000 at the five points nearest the crossings | `make ber BG=1 ZC=384 SEED=1` |
| fixed-point loss at 10% BLER, BG2 Zc=52 rate 1/3 | 0.2 dB | 0.176 dB (0.161 to 0.191) at seed 1, 0.184 dB (0.165 to 0.199) at seed 2, 0.178 dB (0.159 to 0.192) at seed 3; 1,000 blocks per point, 8,000 to 9,000 at the seven points from -0.6 to -0.1 dB | `make ber BG=2 ZC=52 SEED=1` |
| 4-bit against 8-bit HARQ storage, loss at 10% BLER after combining rv 0 and rv 2 (QPSK, E = 1.5 K' each), BG1 Zc=384 | 0.25 dB, whole 95% interval below | 0.062 dB (95% interval 0.052 to 0.071) at seed 1, with 1,000 blocks per point and 2,000 at -0.8, -0.7 and -0.6 dB on a 0.05 dB grid; 0.047 dB (0.038 to 0.059) at seed 2, with 1,000 blocks at each of 6 points 0.1 dB apart | `make ber-harq BG=1 ZC=384 SEED=1`, `make ber-harq BG=1 ZC=384 SEED=2 REFINE=0` |
| the same, BG2 Zc=52 | 0.25 dB, whole 95% interval below | 0.039 dB (0.029 to 0.053) at seed 1, with 4,000 or 5,000 blocks at the ten points from -0.5 to 0.4 dB; 0.089 dB (0.056 to 0.117) at seed 2, with 2,000 or 3,000 blocks at the five points from -0.6 to -0.2 dB; 1,000 blocks at every other point | `make ber-harq BG=2 ZC=52 SEED=1` (run beside the other candidate tables, see `doc/harq.rst`), `make ber-harq BG=2 ZC=52 SEED=2 REFINE=2000` |
| line and branch coverage of `rtl/`, and cover points | 90%, every point | 99.8% of lines (4,876 of 4,888), 99.7% of branches (2,038 of 2,044), 82 of 82 cover points, in the closing CI run | `make coverage` (run by `make ci`) |
| mutants killed | 30, at most two waived | 83 rows: 77 killed, M37, M64 and M65 proved equivalent, M05 and M22 waived, M77 a listed survivor (two proofs undecided, known issues), in the closing CI run | `make mutants` (run by `make ci`) |
| whole top, slow corner, 2.5 ns | no failing path | see the synthesis table below | `make synth BUILD=large`, `make synth BUILD=small` |
| synthesized top passes a top-level test | pass | pass on this tree's netlists, 1,373 cycles (large), 1,679 (small), bit for bit against the model | `make gates-top_smoke` |
| control outputs known after a reset from unknown state | every valid, ready and irq known | pass on this tree's netlists, 4,405 cycles checked after reset, both builds | `make gates-top_reset` |

The loss intervals come from a paired bootstrap and leave out the bias of
interpolating between grid points. The engine's arithmetic has not changed
since they were measured, and every engine test still matches the model bit
for bit. The BG2 margin is thin, as the known issues say.

The whole top at the slow corner and 2.5 ns (`make synth BUILD=large`,
`make synth BUILD=small`). Before buffering, every net is still unbuffered;
synthesis's layout estimate adds wires, the clock tree and port buffers. The
reset is timed like every other input, with the budget of a registered
partner (`syn/constraint.sdc`).

| build | cells | macros | worst setup slack |
|---|---|---|---|
| large | 1,554,400 | 1,696 | +150.1 ps before buffering (a UCI rate recovery triangle's lane start), +48 ps by synthesis's layout estimate (TIME into an engine stop unit), no failing endpoint |
| small | 955,085 | 1,089 | +68.7 ps before buffering (the completion FIFO's head into its next entry), +69 ps by the layout estimate (an engine soft packer's fill level), no failing endpoint; the estimate is below the +79 ps this build had before the reset was timed (known issues) |

The macro counts are those of the runs with preemption, and no RAM changed
since. Each log ends with a reset probe, which lists the endpoints that keep
less than 80 ps when the reset arrives 400 ps late, about where the
estimate's buffer tree delivers it: 7 on the large build and 166 on the
small one (`doc/verification.rst`, Synthesis). `tools/log-excerpts/` keeps
the lines of both runs.

The units alone (`make synth SYNTH_TOP=<module> SYNTH_F=rtl/<unit>/<unit>.f`):

| unit | cells | macros | worst setup slack before buffering |
|---|---|---|---|
| `pud_ldpc_engine` (one engine, with its soft path) | 566,814 | 607 | +118.4 ps (+168 ps by the layout estimate) |
| `pud_uci_rr` (one of three) | 73,028 | 128 | +323.7 ps |
| `pud_uci_demux` | 53,725 | 0 | +392.2 ps |
| `pud_ulsch_rr` | 42,680 | 64 | +320.7 ps |
| `pud_frontend` | 49,053 | 5 | +250.8 ps |
| `pud_harq` (with parking and resuming) | 38,858 | 25 | +344.0 ps |
| `pud_ingest` | 16,088 | 0 | +319.5 ps |
| `pud_regs` (with the preemption registers and the URGENT record pick) | 17,686 | 0 | +568.4 ps |
| `pud_crc_deseg` (with its second context) | 8,861 | 4 | +260.3 ps |
| `pud_cb_sched` (with the soft output and the park decisions) | 5,036 | 0 | +546.4 ps |

Each engine's soft buffer places 48 `fakeregfile_128x64` (12 banks of 68
words by 256 bits, using 68 of 128 words), 13,209 um2 of macro area per
engine, and its engine row counts them. Before the soft path the engine had
539,815 cells, 559 macros and +230 ps.

Each `pud_uci_rr` places 64 `fakeregfile_64x64` for its triangle staging
banks, using 8 of 64 bits, and 64 `fakeregfile_32x46` for its segment banks,
using 34 of 46 (two entries a word). The aim of 96 macros a unit is not met,
as the known issues in `doc/verification.rst` say.

`make pnr` takes each unit whole through synthesis, placement and routing
under the OpenROAD flow scripts, from one configuration (`syn/config.mk`)
and one SDC (`syn/constraint.sdc`), at 400 MHz and the WC and BC corners,
with a minimum and a maximum delay on every port, the reset included. After
the clock tree the port delays refer to the clock pin of the unit's median
register (`syn/port_clock.tcl`), as a partner on the same clock tree sees
the clock, and setup and hold are repaired only then. It then proves the
routed netlist equal to the RTL and runs the unit's own test on it from
unknown values. The engine, about 517,000 cells at 384 lanes, is laid out at
32 lanes (`make pnr-engine_lanes`), and the top is laid out unit by unit.
Seed 7, figures in ps, every net routed, every unit on the RTL of this tree:

| unit | routed cells | macros | WC setup / hold | BC setup / hold | DRC | equivalence |
|---|---|---|---|---|---|---|
| `pud_cb_sched` | 10,415 | 0 | +552.5 / +26.9 | +1015.9 / +8.4 | 0 | proved |
| `pud_regs` | 25,186 | 0 | +1023.8 / +55.6 | +1276.5 / +8.7 | 0 | proved |
| `pud_ingest` | 22,218 | 0 | +1073.0 / +54.0 | +1261.1 / +8.5 | 0 | proved |
| `pud_harq` | 58,431 | 25 | +572.6 / +21.1 | +1197.7 / +8.3 | 0 | proved |
| `pud_uci_demux` | 76,581 | 0 | +906.2 / +61.8 | +1205.8 / +9.5 | 0 | proved |
| `pud_crc_deseg` | 13,194 | 4 | +466.2 / +57.4 | +1211.1 / +9.1 | 0 | proved |
| `pud_frontend` | 69,664 | 5 | +560.5 / +8.3 | +1173.8 / +2.4 | 0 | proved |
| `pud_uci_rr` | 115,080 | 128 | +682.6 / +31.3 | +1145.6 / +5.2 | 0 | proved |
| `pud_ulsch_rr` | 69,664 | 64 | +887.0 / +83.0 | +1233.7 / +11.0 | 0 | proved |
| `pud_ldpc_engine`, 32 lanes | 142,309 | 53 | +300.0 / +63.1 | +1103.8 / +18.2 | 0 | proved |

Every unit's netlist test passes. `doc/verification.rst` has the cells before
layout, the netlist tests, each unit's worst input, output and reset path and
the layout settings, and `tools/log-excerpts/` the lines of each run. The engine's row is its
run with the slot-deadline governor, the kept lifting size registers of
its shift networks and the soft path, whose soft buffer is 4 of its macros at
32 lanes, and that document also gives the earlier figures for it.

## Status

Release 1.0 with five additions. HARQ4, GOV, CBS, SOFT and URGENT are built
in every unit they touch, specified in the interface chapter and, for
URGENT, in its own chapter (`doc/preempt.rst`), followed by the model, and
tested at the top level on both builds, in the random job mixes, by new
mutant rows and by coverage. For URGENT the scheduler decides at the head of
its block commands whether a block parks, the HARQ manager parks blocks
(write-back only, with an 8-bit copy of HARQ4 blocks in the park ring), pins
their regions and reads them back for their resume on a share of its read
IDs of their own, the front end re-issues the records of parked blocks, CRC
and desegmentation keep a second job context and interleave the TB stream by
`m_axis_tb_tid`, and the register file writes an URGENT job's record ahead of
older jobs. The target holds on both builds (`make test-top_preempt`, table
above). Every completion record carries its ring index.

A job that leaves the new options off runs as in release 1.0, bit for bit
and cycle for cycle at every port, except record word 3 and the HARQ read
issue, which now paces its ARs by the beats of each burst so that
retransmissions stay ahead of a late read burst. `make trace-release` checks
this outside CI against the release 1.0 RTL with that pacing applied, on
eight tests and both builds. Since release 1.0 the front end also rejects,
with DESC, a job with a symbol record of no REs below NSYM and a polar class
whose E is below K + n_PC, a job's completion record waits until the ingest
has taken all its beats, and a record carries ABORT when a quiesce cut or
dropped one of its UCI packets (interface chapter). A third engine on a
shared shift network is not built.

`make test` runs 258 unit and top-level tests on the large build and 254 on
the small one, `make formal` fourteen proof jobs (the governor's
arithmetic as 30 lemmas on each build, all proved unbounded), and `make
mutants` 83 one-line faults: 77 killed, M37, M64 and M65 proved
equivalent, M05 and M22 waived, and M77 a listed survivor. Every unit closes
`make pnr` with its equivalence proved.

The known issues in `doc/verification.rst` hold no data corruption or hang
that a test or review has found. They list the thin BG2 margin, the UCI rate
recovery's macro count above its aim, the small build's layout estimate
below the figure it had before the reset was timed and the large build's
below the aim of 50 ps, the engine's proof and netlist test at 32 lanes only,
the governor's arithmetic proved for the governor alone, the parking proof's
depth and the parking model's assumptions, mutant M77 without a proof, and
weaknesses of some checks, each with its reason.

py3gpp 0.6.0 from PyPI is the independent implementation that the model and
the tests compare against.
