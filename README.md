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
  16 jobs queued, and a per-symbol UCI plan written by L1 software.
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
make test BUILD=large SEED=7
make lint elab formal
make ber BG=2 ZC=52
make synth BUILD=large
make model
```

`make ci` runs lint, the design read, the proofs, the mutants and every test
on both builds, and ends with a line of passed and failed checks (145 checks
in about 22 minutes on 8 cores). `.ci/run` installs what it needs and calls
`make ci`. The tools that run each step are listed in `tools/README.rst`.

## Documents

The specification is in `doc/`: `interface.rst` (ports, registers, descriptor,
streams, HARQ memory, completion records, quiesce and reset),
`architecture.rst`, one chapter per unit, `design_review.rst` and
`verification.rst` (test plan and known issues).

## Measured results

Every figure names the make target that measured it, on the large build at
seed 7 unless the row says otherwise. Targets are the requirements' figures.

| figure | target | measured | make target |
|---|---|---|---|
| decoded throughput, BG1 Zc=384, every row, 8 full iterations | 2.0 Gb/s at 400 MHz | 2.118 Gb/s (5.295 bits per cycle between the first and last TB) | `make test-top_throughput` |
| read slots per iteration, every row active | 316 + 12 (BG1), 197 + 12 (BG2) | 324 (BG1), 207 (BG2) | `make test-engine` |
| HARQ-ACK latency, N = 1024, T = 47, HARQ reads in flight | 64 cycles | 34 cycles | `make test-top_ack_latency` |
| input stall of a retransmission at E = 12672 | none stated | 1 cycle | `make test-top_retx_stall` |
| fixed-point loss at 10% BLER, BG1 Zc=384 rate 1/3 | 0.2 dB | 0.096 dB, 1000 blocks per point | `make ber BG=1 ZC=384` |
| fixed-point loss at 10% BLER, BG2 Zc=52 rate 1/3 | 0.2 dB | 0.196 dB, 1000 blocks per point | `make ber BG=2 ZC=52` |
| line and branch coverage of `rtl/`, and cover points | 90%, every point | 99.6% lines, 99.3% branches, 24 of 25 points, on the tree before the last engine timing change | `make coverage` |

Slow-corner synthesis of each unit alone at 2.5 ns, before layout
(`make synth SYNTH_TOP=<module> SYNTH_F=rtl/<unit>/<unit>.f`):

| unit | cells | worst setup slack |
|---|---|---|
| `pud_ldpc_engine` (one engine) | about 502,000 | -211 ps unbuffered, +81 ps by synthesis's layout estimate |
| `pud_uci_rr` (one of three) | 460,983 | -4 ps |
| `pud_uci_demux` | 46,692 | +130 ps |
| `pud_ulsch_rr` | 41,784 | +180 ps |
| `pud_frontend` | 24,453 | +27 ps |
| `pud_harq` | 20,317 | +231 ps |
| `pud_ingest` | 14,924 | +130 ps |
| `pud_regs` | 10,917 | +19 ps |
| `pud_crc_deseg` | 5,180 | +619 ps |
| `pud_cb_sched` | 1,707 | +1056 ps |

`make pnr` takes each finished unit whole through synthesis, placement and
routing under the OpenROAD flow scripts, from one configuration
(`syn/config.mk`) and one SDC (`syn/constraint.sdc`, with
`syn/reset_timing.sdc` after placement), at 400 MHz and the WC and BC
corners. Only two units have been through it so far:

| unit | routed cells | macros | WC setup / hold (ps) | BC setup / hold (ps) | DRC | equivalence |
|---|---|---|---|---|---|---|
| `pud_crc_deseg` | 7,884 | 0 | +942 / +57.8 | +1207.6 / +0.9 | 0 | proved |
| `pud_ulsch_rr` | 59,645 | 64 | +463.6 / +66.4 | +989.8 / +5.1 | 0 | not proved on the last run |

## Status

All units are built and run end to end in both builds under the top-level
testbench, bit for bit against the model. `make test` runs 71 unit and
top-level tests, `make formal` four proofs, and `make mutants` 30 one-line
faults. What is missed or not yet run is listed under "Known issues" in
`doc/verification.rst`: among them the UCI rate recovery's area and timing,
the engine's timing before layout buffering, the layout of the remaining
units and of the top, and coverage in CI.

py3gpp 0.6.0 from PyPI is the independent implementation that the model and
the tests compare against.
