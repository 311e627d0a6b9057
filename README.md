# Lashio-LDPC

Lashio-LDPC is a NAND read-recovery and soft-decoding subsystem for an
enterprise NVMe SSD controller. It takes codewords that failed the first-pass
hard decoder, walks programmable read-retry tables, gathers hard and up to
3-bit soft reads, decodes them in two layered min-sum LDPC engines for a
4 KiB quasi-cyclic code (Z = 256, 16 x 148 base matrix, rate 0.89) and
writes corrected data and completion records to DRAM. It serves 32 job
queues (16 NVM sets with a host-read and a relocation class each) and runs
on one 425 MHz clock in ASAP7.

## Block diagram

```
                 +-------+     +-------+     +-------+
 s_axis_desc --->| intake|<--->| sched |<--->| retry |---> m_axis_rcmd
                 +-------+     +-------+     +-------+
                     |             |  ready      ^  |  expectation
                     |             v             |  v
 s_axil ------>  +-------+     +--------+    +-----------+
   irq <-------  | regs  |     | engine |    | assembler |<--- s_axis_sense
                 +-------+     |  x 2   |    +-----------+
                     |         +--------+          |
               tables to       ^  load  |          v
               all units       |        |      +-------+
                               +--------)------| cwbuf |
                                        | unload +-------+
                                        v
                                   +--------+
                                   | output |---> m_axi (data, records)
                                   +--------+
```

## Features

- AXI4-Lite register block with two-bank shadowed tables (LLR, decoder
  profiles, retry tables), commit at job boundaries, per-queue counters, an
  event log and one coalesced interrupt.
- 32 descriptor queues of 16 entries in one SRAM, with duplicated queue
  pointers that repair a corrupted copy, and a completion ring in DRAM with a
  phase bit.
- Admission with per-queue reservations and caps, weighted deficit round
  robin dispatch charged in engine cycles with revocation of a loaded job,
  queue abort and a per-job watchdog.
- Retry walk over per-page-type tables of up to 16 stages, hard read plus 0,
  2, 4 or 6 strobes, and an epoch per stage so that late sense data never
  merges into a later stage.
- Soft-read assembler that accepts reads in any order at one beat per cycle,
  and a 32-slot codeword buffer with row parity.
- Two decoder engines, each with 256-lane shifters, two circulants per cycle,
  a column interlock that keeps the pipelined decode bit-exact with the
  sequential layered schedule, per-iteration normalization and offset chosen
  by band, early stop after 16 clean layers, and ping-pong APP banks so the
  next codeword loads during a decode.
- CRC-32C check at 256 bits per cycle and an AXI4 write master with 4 KiB
  splitting, several bursts in flight and a write-error status.
- One-hot control FSMs with illegal-state recovery of the job in hand.

- History cache of 4,096 entries with threshold tracking, and quarantine of
  a slot whose read never returns.

What is not built, what fails and which targets are missed is listed in
dv/known_issues.txt.

## Measured results

The figures below were measured on the RTL by the make target named in each
row, at the stated clock of 425 MHz. Targets are the customer's.

| Quantity | Target | Measured | Make target |
| --- | --- | --- | --- |
| Engine cycles per iteration, team code table | about 280 plus stalls | 284.4 | `make sim T=engine_throughput SIM=verilator` |
| Engine cycles per eight-iteration codeword | 3,482 or fewer | 2,275 | `make sim T=engine_throughput SIM=verilator` |
| Block throughput, 3-bit soft mix, 48 jobs, two engines | 1 GB/s | 1,110.5 MB/s | `make sim T=top_throughput SIM=main` |
| Per-engine throughput, same run | 500 MB/s | 555.3 MB/s | `make sim T=top_throughput SIM=main` |
| Block throughput, 400 jobs | 1 GB/s | 1,561.2 MB/s | `make sim T=top_throughput_long SIM=main LONG=1` |
| Light-queue share of engine cycles, every 256-job window | 45% to 55% | 50.5% to 51.5% | `make sim T=top_fairness SIM=main` |
| Light-queue worst latency, NAND time excluded | 6,576 cycles (isolated worst plus one capped decode) | 2,208 cycles | `make sim T=top_fairness SIM=main` |
| Decoding success at the float model's 90% point | 88% or more | 90.3% (model) | `make accuracy` |
| Synthesis, whole block, slow corner | 2.353 ns met | met, 10 ps spare, 976,858 cells | `make synth` |
| Top-level jobs matching the model, three wear sets | 2,000 | 2,100 of 2,100 (main simulator) | `make sim T=top_e2e_long SIM=main LONG=1`, with _2 and _3 |
| Synthesis, one engine, slow corner | 2.353 ns met | met, 12 ps spare, 369,400 cells | `make synth SYNTH_TOP=lsh_engine SYNTH_F=syn/lsh_engine.f` |
| Slot protocol model | no error | no error, 5,874,492 states | `make model` |

The accuracy figure comes from the bit-exact model, which the engine tests
show equal to the RTL on every codeword they run. The synthesis slack is the
synthesis tool's estimate of the layout. Place and route has not been run.

## Build and test

The test command is `make test`. It runs every unit and top-level test in
both simulators and the Python model self-tests, and fails on any failure
not listed in dv/known_issues.txt. CI runs `.ci/run`, which installs the
packages it needs and runs `make lint`, `make elab`, `make test` and
`make mutants`.

| Target | Does |
| --- | --- |
| `make lint` | Verilator -Wall and slang on the shipped top, waivers in rtl/lint/waivers.vlt |
| `make elab` | synthesis front end under chip rules: no latch, loop, undriven or multiply driven net |
| `make test` | all tests, both simulators |
| `make sim T=name SIM=main` | one test in one simulator (main or verilator) |
| `make mutants` | the deliberate one-line faults of dv/mutants/mutants.csv, each on a copy of the RTL |
| `make model` | the Murphi slot protocol model (needs rumur) |
| `make synth` | synthesis of the whole block at the slow corner |
| `make accuracy` | use-case accuracy run of the models |

The tools behind each step and their versions are listed in tools/README.rst.

## Documents

| Document | Content |
| --- | --- |
| doc/interface.rst | ports, formats, decode arithmetic, registers, statuses |
| doc/architecture.rst | units and the signals between them |
| doc/design_review.rst | faults found in the plan, their fixes and tests |
| doc/protocol_model.rst | the slot protocol model, its rules and counterexamples |
| doc/common.rst | RAM tiling and the duplicated-pointer repair rule |
| include/lsh_regs.h | register offsets and fields for software |
| dv/known_issues.txt | failing tests, missed targets and features not yet built |
