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

## Using it

```
python3 model/pusch.py --bg 1 --zc 384 --qm 8 --layers 4 --rv 2 --ack 4 --csi1 12 --csi2 40 --snr 9.5 --seed 7 --out vec/
make test BUILD=large SEED=7 VEC=vec/
make test BUILD=large SEED=7
make lint elab formal
make ber BG=2 ZC=52
make synth BUILD=large
make model
```

The first two lines write a job's vectors and run the top-level testbench on
them, with the same checks as the top-level tests. Without `VEC`, `make test`
runs every unit and top-level test of the build. `python3 model/pusch.py
--random N` writes a run of N jobs drawn at random over the whole parameter
range. `make model` needs Debian's `rumur` package, and `make synth` of the
large build takes about 20 minutes and 9 GB.

`make ci` runs lint, the design read, the proofs, the mutants, coverage and
every test on both builds side by side, and ends with a line of passed and
failed checks (159 checks in about 24 minutes on 8 cores, from a fresh
clone). `.ci/run` installs what it needs and calls `make ci`. `make pnr` and `make gates` run outside CI. The tools that run each
step are listed in `tools/README.rst`.

## Documents

The specification is in `doc/`: `interface.rst` (ports, registers, descriptor,
streams, HARQ memory, completion records, quiesce and reset),
`architecture.rst`, one chapter per unit, `design_review.rst` and
`verification.rst` (test plan, layout and synthesis results, known issues).

## Measured results

Every figure names the make target that measured it, on the large build at
seed 7 unless the row says otherwise. Targets are the requirements' figures.

| figure | target | measured | make target |
|---|---|---|---|
| decoded throughput, BG1 Zc=384, every row, 8 full iterations | 2.0 Gb/s at 400 MHz | 2.113 Gb/s (5.283 bits per cycle between the first and last TB) | `make test-top_throughput` |
| read slots per iteration, every row active | 316 + 12 (BG1), 197 + 12 (BG2) | 324 (BG1), 206 (BG2) | `make test-engine` |
| HARQ-ACK latency, N = 1024, T = 47, HARQ reads in flight | 64 cycles | 36 cycles | `make test-top_ack_latency` |
| HARQ-ACK latency over random job mixes, HARQ-ACK stream always ready | 64 cycles | worst 62 cycles (seeds 1 to 3, 48 jobs each) | `make test-top_random_s1` to `_s3` |
| input stall of a retransmission at E = 12672 | none stated | 0 cycles | `make test-top_retx_stall` |
| front-end job rate, 40 short jobs at 400 cycles of descriptor latency | none stated (the test fails above 128 cycles a job) | 64.0 cycles a job (seeds 7, 1, 2, 3, 11, 12) | `make test-frontend_rate` |
| back-to-back short jobs at the LLR input, 400 cycles of descriptor latency | none stated (the test fails above 128 cycles a job) | 85.0 cycles a job (40 jobs) | `make test-top_short_jobs` |
| fixed-point loss at 10% BLER, BG1 Zc=384 rate 1/3 | 0.2 dB | 0.094 dB (95% interval 0.086 to 0.101) at seed 1, 0.091 dB (0.083 to 0.099) at seed 2; 1,000 blocks per point, 2,000 at the five points nearest the crossings | `make ber BG=1 ZC=384 SEED=1` |
| fixed-point loss at 10% BLER, BG2 Zc=52 rate 1/3 | 0.2 dB | 0.176 dB (0.161 to 0.191) at seed 1, 0.184 dB (0.165 to 0.199) at seed 2, 0.178 dB (0.159 to 0.192) at seed 3; 1,000 blocks per point, 8,000 to 9,000 at the seven points from -0.6 to -0.1 dB | `make ber BG=2 ZC=52 SEED=1` |
| line and branch coverage of `rtl/`, and cover points | 90%, every point | 99.7% lines (3448/3460), 99.6% branches (1388/1394), 30 of 30 points | `make coverage` (run by `make ci`) |
| mutants killed | 30, at most two waived | 28 killed, 2 waived as equivalent, no survivor | `make mutants` |
| synthesized top passes a top-level test | pass | pass, 1,741 cycles (small build), 1,363 cycles (large build), on the tree before the last merges | `make gates-top_smoke` |
| control outputs known after a reset from unknown state | every valid, ready and irq known | pass, 4,405 cycles checked after reset, both builds, on the tree before the last merges | `make gates-top_reset` |

The loss intervals come from a paired bootstrap and leave out the bias of
interpolating between grid points. The BG2 margin is thin, as the known
issues say.

Slow-corner synthesis at 2.5 ns, before layout. The units alone
(`make synth SYNTH_TOP=<module> SYNTH_F=rtl/<unit>/<unit>.f`):

| unit | cells | macros | worst setup slack |
|---|---|---|---|
| `pud_ldpc_engine` (one engine) | 508,420 | 559 | +2 ps unbuffered, +15 ps by synthesis's layout estimate |
| `pud_uci_rr` (one of three) | 71,772 | 192 | -60 ps unbuffered, +2 ps by synthesis's layout estimate |
| `pud_uci_demux` | 46,692 | 0 | +130 ps |
| `pud_ulsch_rr` | 41,784 | 64 | +180 ps |
| `pud_frontend` | 27,270 | 5 | +139 ps unbuffered, +266 ps by synthesis's layout estimate |
| `pud_harq` | 20,317 | 21 | +231 ps |
| `pud_ingest` | 14,924 | 0 | +130 ps |
| `pud_regs` | 10,917 | 0 | +19 ps |
| `pud_crc_deseg` | 5,180 | 0 | +619 ps |
| `pud_cb_sched` | 1,707 | 0 | +1056 ps |

The whole top (`make synth BUILD=large`, `make synth BUILD=small`), measured
on the tree before the last merges (the UCI macros, the split engine and the
registered statistics were in, the layout's UL-SCH index fix was not):

| build | cells | macros | worst setup slack |
|---|---|---|---|
| large | 1,403,560 | 1,784 | -301 ps unbuffered, +47 ps by synthesis's layout estimate |
| small | 850,745 | 1,225 | -321 ps unbuffered, +9 ps by synthesis's layout estimate |

`make pnr` takes each unit whole through synthesis, placement and routing
under the OpenROAD flow scripts, from one configuration (`syn/config.mk`)
and one SDC (`syn/constraint.sdc`, with `syn/reset_timing.sdc` after
placement), at 400 MHz and the WC and BC corners, then proves the routed
netlist equal to the RTL and runs the unit's test on it. The engine runs at 32
lanes (`make pnr-engine_lanes`). Seed 7, figures in ps:

| unit | routed cells | macros | WC setup / hold | BC setup / hold | DRC | equivalence |
|---|---|---|---|---|---|---|
| `pud_cb_sched` | 3,953 | 0 | +969.4 / +30.6 | +1225.0 / +10.1 | 0 | proved |
| `pud_regs` | 18,071 | 0 | +207.5 / +79.1 | +1100.3 / +9.3 | 0 | proved |
| `pud_ingest` | 21,995 | 0 | +384.6 / +30.4 | +926.9 / +8.8 | 0 | proved |
| `pud_harq` | 45,914 | 21 | +346.7 / +39.9 | +1036.9 / +3.9 | 0 | proved |
| `pud_uci_demux` | 69,023 | 0 | +687.5 / +71.4 | +1112.8 / +8.2 | 0 | proved |
| `pud_crc_deseg` | 8,322 | 0 | +885.5 / +70.5 | +1191.8 / +9.8 | 0 | proved |
| `pud_ulsch_rr` | 69,500 | 64 | +386.7 / +75.6 | +979.9 / +8.0 | 0 | proved |
| `pud_frontend` | 41,088 | 5 | +381.1 / +24.0 | +1020.4 / +8.6 | 0 | proved |
| `pud_uci_rr` | 127,194 | 192 | +287.7 / +36.7 | +904.2 / -2.3 | 0 | no answer |
| `pud_ldpc_engine`, 32 lanes | 94,744 | 49 | +360.6 / +69.5 | +1073.3 / -2.2 | 0 | no answer |

## Status

All units are built and run end to end in both builds under the top-level
testbench, bit for bit against the model, on directed cases and on random
job mixes over the whole parameter range. `make test` runs 78 unit and top-level tests on the large build and 76 on the small one,
`make formal` six proof runs, and `make mutants` 30 one-line faults.

This is not yet release 1.0. The release needs `make pnr` to close on every
unit, and two units miss hold at the fast corner by about 2 ps, with their
equivalence checks unanswered. The whole top also misses 2.5 ns before
layout buffering by about 300 ps, on paths in the UCI rate recovery, the
front end, the ingest, the demultiplexer and the engine that pass in each
unit alone. These and the other open items are listed under "Known issues" in
`doc/verification.rst`.

py3gpp 0.6.0 from PyPI is the independent implementation that the model and
the tests compare against.
