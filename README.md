# Lashio-LDPC

Lashio-LDPC is a NAND read-recovery and soft-decoding subsystem for an
enterprise NVMe SSD controller. It decodes a codeword's first hard read in
a bit-flipping engine, or takes codewords that failed the first pass
elsewhere, walks programmable read-retry tables, gathers hard and up to
3-bit soft reads, decodes them in two layered min-sum LDPC engines for a
4 KiB quasi-cyclic code (Z = 256, 16 x 148 base matrix, rate 0.89) and
writes corrected data and completion records to DRAM. It serves 32 job
queues (16 NVM sets with a host-read and a relocation class each) and runs
on one 425 MHz clock in ASAP7.

This is release 1.4 of the block, and its VERSION register reads
0x00010400. It is release 1.3 with cross-die XOR page rebuild, the fourth
item of the specification's later work: a job whose walk fails can be
rebuilt from the other members of its stripe, the same page on other dies
of a superblock, one of which holds the XOR of the others. A descriptor
without the rebuild bit behaves as in release 1.3. The selectable 16 KiB
code is not started. No data corruption or hang is known. The misses and
weaknesses of this release are listed in dv/known_issues.txt.

## Block diagram

```
                 +-------+     +-------+     +-------+
 s_axis_desc --->| intake|<--->| sched |<--->| retry |---> m_axis_rcmd
                 +-------+     +-------+     +-------+
                     |          |ready |         ^  |  expectation
                     |          v      v         |  v
 s_axil ------>  +-------+  +--------+ +-------+ +-----------+
   irq <-------  | regs  |  | engine | | first | | assembler |<--- s_axis_sense
                 +-------+  |  x 2   | | pass  | +-----------+
                     |      +--------+ +-------+       |
               tables to       ^  |      ^  |          v
               all units       |  | load |  |      +-------+
                               +--)------+--)------| cwbuf |
                                  | unload  |      +-------+
                                  v         v
                                 +-----------+
                                 |  output   |---> m_axi (data, records)
                                 |  + XOR    |
                                 +-----------+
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
  counts each strobe of a stage once and drops repeated and stale packets,
  and a 32-slot codeword buffer with 32 parity bits a row held in the SRAM
  macros beside the data.
- Two decoder engines, each with 256-lane shifters, two circulants per cycle,
  a column interlock that keeps the pipelined decode bit-exact with the
  sequential layered schedule, per-iteration normalization and offset chosen
  by band, early stop after 16 clean layers, and ping-pong APP banks so the
  next codeword loads during a decode.
- CRC-32C check at 256 bits per cycle and an AXI4 write master with 4 KiB
  splitting, several bursts in flight and a write-error status.
- One-hot control FSMs with illegal-state recovery of the job in hand in
  every state, and a record of which unit holds each job, so a recovered job
  never runs twice.
- Every RAM array on macros fills at least half the depth of its tiles, and
  the wrappers choose the register file or SRAM kind by area.
- History cache of 4,096 entries with threshold tracking, and quarantine of
  a slot whose read never returns.
- Stall detection: a decode whose unsatisfied-check count stops falling for
  a programmable window of iterations ends early as a failed decode, with
  a margin per profile, a stall deferred while a run of clean layers is
  open, the count of stalled decodes in each completion record and a
  QSTALL counter per queue. With the window at 0 the block behaves as
  release 1.0.
- First pass: a gradient-descent bit-flipping engine on the code table of
  the min-sum engines, with a column view built at the enable that follows a
  code-table write, a syndrome pass, one base column a cycle with a
  visibility distance of four columns, thresholds from -5 to 0 per
  iteration, a stop at the first column that clears the syndrome, two banks
  so the next codeword loads during a decode, and checked FSMs whose
  recovery keeps the loaded job. Stage F reads the codeword once at the
  offset of the walk's start stage. The first-pass engine has its own
  deficit round robin, reads the codeword buffer through a third lane at the
  lowest bank priority, and unloads through a third output source. The
  completion record says whether a first pass ran and decoded the job, and
  QFPFAIL counts failed first passes per queue.

- Neighbor stages: a RETRY entry with its neighbor flag reads the
  aggressor page (page + delta of the pair of victim and neighbor page type
  in the banked NEIGHBOR window) at strobe 7 after one or three victim
  reads, and the bins become {neighbor bit, count}. A descriptor's noagg
  bit or an aggressor page outside the block gives the pair's fixed
  neighbor bit and no read. Any stage can name any of the 16 LLR tables,
  and the tracked offset folds the two neighbor halves of the histogram.

- Cross-die rebuild: a job with the rebuild bit whose walk ends
  UNCORRECTABLE or CRC_MISMATCH is checked against its stripe map (four
  banked maps of 16 entries in the STRIPE window), waits for the block's
  one rebuild accumulator, granted by round robin over queues and then
  slots, and then reads and decodes every other member in map order, each
  in a walk of its own from its own history-cache entry, on the member's
  channel and die, charged to the job's queue. Every member's CRC-32C is
  checked (the parity member's against the adjusted rule of an even
  stripe), and a match is XORed into the accumulator in lsh_output, 132
  columns with parity in register-file tiles. The rebuilt data is checked
  by its CRC and written to the job's destination, and the job ends
  REBUILT, REBUILD_MEMBER, REBUILD_CRC or BAD_STRIPE. REBUILD_WDOG bounds
  an owner, a fault or parity error restarts the rebuild once, and the
  record gives the member walks and their decodes, with QREBUILT and
  QRBFAIL counting per queue.

What is not built, what fails and which targets are missed is listed in
dv/known_issues.txt.

## Measured results

The figures below were measured on the RTL by the make target named in each
row, at the specified clock of 425 MHz. Targets are the specification's.
Throughput figures give the mean decoder iterations a decode of their
workload, which is a 3-bit soft-read mix.

| Quantity | Target | Measured | Make target |
| --- | --- | --- | --- |
| Engine cycles per iteration, team code table | about 280 plus stalls | 284.4 | `make sim T=engine_throughput SIM=verilator` |
| Engine cycles per eight-iteration codeword | 3,482 or fewer | 2,275 | `make sim T=engine_throughput SIM=verilator` |
| Block throughput, 48 jobs, mean 8.04 iterations | 1 GB/s | 1,091.0 MB/s | `make sim T=top_throughput SIM=main` |
| Per-engine throughput, same run | 500 MB/s | 545.5 MB/s | `make sim T=top_throughput SIM=main` |
| Block throughput, 400 jobs, mean 8.01 iterations | 1 GB/s | 1,480.2 MB/s on the release 1.1 RTL, not run again on this RTL | `make sim T=top_throughput_long SIM=main LONG=1` |
| Light-queue share of engine cycles, every 256-job window | 45% to 55% | 49.5% to 50.5% | `make sim T=top_fairness SIM=main` |
| Light-queue worst latency, NAND time excluded | isolated worst plus one capped decode (6,576 cycles) | 2,208 cycles | `make sim T=top_fairness SIM=main` |
| Light-queue share, heavy queue's profile with stall detection (W = 3, M = 0) | 45% to 55% | 49.0% to 50.8% | `make sim T=top_fairness_stall SIM=main` |
| Light-queue worst latency, same run | isolated worst plus one capped decode (6,591 cycles) | 3,156 cycles | `make sim T=top_fairness_stall SIM=main` |
| Decoding success at the float model's 90% point, 2,000 codewords | 88% or more on the RTL | 89.6% on the engine RTL, equal to the bit-exact model on 2,000 of 2,000 (float 89.2%) | `make accuracy` |
| Same, stall detection on, W = 3, M = 0 | 88% or more on the RTL | 89.6%, equal to the bit-exact model on 2,000 of 2,000, no decode stalled | `make accuracy` |
| Same, stall detection on, W = 3, M = 16 | 88% or more on the RTL | 89.6%, equal to the bit-exact model on 2,000 of 2,000, no decode stalled | `make accuracy` |
| Mean engine cycles of the 208 failing decodes at that point | reported | 2,274 with W = 0 and 2,274 with either stall profile | `make accuracy` |
| Stall set, use-case-4 codewords at cap 32, RTL success with W = 0, W = 3 and M = 0, W = 3 and M = 16 | reported, RTL equal to the bit-exact model | 100%, 100%, 99.95%, equal on 2,000 of 2,000 in each | `make accuracy` |
| Same, stalled decodes that succeed with W = 0 | reported | none with M = 0, 1 of 2,000 with M = 16 | `make accuracy` |
| Stall set, 2,000 codewords at a raw bit error rate of 0.024, cap 8, RTL success and stalled share | reported, RTL equal to the bit-exact model | 0% under each profile, stalled 0%, 7.05% and 16.4%, equal on 2,000 of 2,000 in each | `make accuracy` |
| Same, mean engine cycles of failing decodes | reported | 2,274 with W = 0, 2,255 with M = 0, 2,230 with M = 16 | `make accuracy` |
| First-pass throughput, 160 jobs, mean 2.99 first-pass iterations | 2 GB/s | 2,891.6 MB/s | `make sim T=top_fp_throughput SIM=main` |
| Same, 760 jobs, mean 3.00 | 2 GB/s | 2,908.6 MB/s | `make sim T=top_fp_throughput_long SIM=main LONG=1` |
| Soft min-sum throughput beside first-pass traffic, 48 + 48 jobs | 1 GB/s (500 MB/s per engine), with 1 GB/s or more of first pass | 1,105.1 MB/s (552.6 per engine) beside 1,105.1 MB/s of first pass | `make sim T=top_fp_mixed_throughput SIM=main` |
| Light-queue share of first-pass engine cycles, every 256-decode window | 45% to 55% | 48.8% to 51.3% | `make sim T=top_fp_fairness SIM=main` |
| Light-queue worst latency on the first pass, NAND time excluded | isolated worst plus two capped first-pass decodes (6,149 cycles) | 5,613 cycles | `make sim T=top_fp_fairness SIM=main` |
| Light first-pass job's wait behind capped first passes, scheduler unit test | two capped first-pass decodes plus its own turn (10,014 cycles) | 9,921 cycles | `make sim T=sched_fp_s1 SIM=main` |
| First-pass success at several raw bit error rates, 2,000 codewords each | reported, RTL equal to the model | 90% succeed at 0.00246; equal on every codeword (section 5.6 of doc/verification.rst) | `make fp-accuracy` |
| First-pass jobs of both opcodes over the wear sets matching the model | all | 141 of 141, among them 33 first-pass successes, 56 recovered in the walk and a miscorrection | `make sim T=top_fp_wear SIM=main` |
| Long first-pass run of both opcodes matching the model | all | 701 of 701 (main simulator) | `make test LONG=1` (top_fp_long) |
| Top-level jobs matching the model, three wear sets | 2,000 | 2,100 of 2,100 on the release 1.1 RTL; on this RTL top_e2e_long (700 jobs) passes in the main simulator, _2 and _3 were not run again | `make test LONG=1` (top_e2e_long, _2, _3) |
| Top-level jobs with stall detection in five of eight profiles matching the model | all | 712 of 712 on the release 1.1 RTL, not run again on this RTL | `make test LONG=1` (top_e2e_stall_long) |
| Neighbor and plain stages of both opcodes over the wear sets with coupling, matching the model | all | 60 of 60 in both simulators | `make sim T=top_nbr_wear SIM=main`, and `SIM=verilator` |
| Same, long run | all | 600 of 600 in both simulators | `make test LONG=1` (top_nbr_wear_long) |
| Neighbor stage against the plain stage with the same victim reads, 2,000 coupled codewords | the neighbor stage succeeds on more, both on the RTL equal to the model | neighbor 100.00%, plain 62.05% (its own best table), RTL equal to the bit-exact model on 2,000 of 2,000 in each | `make nbr-accuracy` |
| Block throughput, soft workload with a quarter of its decodes on neighbor stages, mean 7.96 iterations | 1 GB/s | 1,114.7 MB/s | `make sim T=top_nbr_throughput SIM=main` |
| Per-engine throughput, same run | 500 MB/s | 557.4 MB/s | `make sim T=top_nbr_throughput SIM=main` |
| Success reported with a nonzero syndrome or a CRC-32C mismatch | never | never, in every top-level test (each record checked against the model) | `make test` |
| Line coverage of the shipped RTL | 90% | 98.4% (4,848 of 4,928) on the release 1.2 RTL, from its rehearsal of CI without the data of topupset_retry and topupset_engine; not measured on this RTL | `make coverage` |
| Branch coverage of the shipped RTL | 90% | 97.0% (2,017 of 2,080), same data | `make coverage` |
| Test-plan cover points hit | all | 118 of 119 in the same data, the first-pass points of the checkers included; the one missed (c_upset_ptr_engine1) is hit only by topupset_engine, whose data was missing; on this RTL the new cover points of the neighbor stage and the scheduler were each seen hit in their own unit runs, and make coverage was not run | `make coverage` |
| Formal proofs at 4 slots and 4 queues | every proof decided | 5 of 5 pass on this RTL in the rehearsal of CI below; sched_wdrr and sched_fp_wdrr bounded at 12 cycles, the others unbounded; retry_jobs bounds the walk's hand-outs and stage starts at L + 2 for a table of L stages, the first pass's at 3 and the whole job's at L + 3 | `make formal` |
| Mutants killed, proved equivalent or waived | 30, at most two waived, four or more on the first pass, and four or more on the neighbor lines of the retry sequencer, assembler and register block | 35 killed, 9 proved equivalent, 2 waived of 46 rows; the 5 rows on the first pass: 3 killed, 2 proved; the 5 rows on the neighbor lines: 5 killed; the 4 rows on else-if heads: 4 killed, one of them by the new test sched_revoke_force; every row ran on this RTL, and the proofs of 007, 012, 013, 022, 028, 029, 032 and 039 passed on it in the rehearsal of CI below, with that of 036 still running when the rehearsal was left (section 6.4 of doc/verification.rst) | `make mutants` |
| Tables rewritten and committed under traffic, changes at job boundaries | pass | pass | `make sim T=top_tables_under_traffic SIM=main` |
| Queue abort under traffic, only that queue's jobs end, every slot freed | pass | pass | `make sim T=top_abort_queue SIM=main` |
| Every input offered a transfer through a reset, first-cycle access after it | none taken in reset | none taken, each port takes one in the first cycle | `make sim T=top_reset_offer SIM=main` |
| Mixed-feature soak, 100 jobs with every fault kind under traffic | every record as the model allows, counters equal to the records, no hang | pass in both simulators (seeds 51 and 58) | `make sim T=top_soak_mixed SIM=main`, and `T=top_soak_mixed_s58` |
| Control upsets under two-engine and first-pass traffic | only the job in hand changed | 9 of 9 tests pass on the release 1.2 RTL (main simulator, in its rehearsal of CI); on this RTL topupset_engine and topupset_retry pass in both simulators, and topnbr_upset and topnbr_phases (slot phases upset in neighbor stages) are added and pass in both | `make sim T=topupset_retry SIM=main`, with _engine, _front, _output, _regs, _unload, _cwbuf, _bf, _bf_walk, and `T=topnbr_upset`, `T=topnbr_phases` |
| Synthesis, whole block with the first-pass engine, slow corner | 2.353 ns met | met, 24 ps spare, 1,137,222 cells, 193,677 flops, on this release's RTL | `make synth` |
| Macros, whole block, each array at half its tile depth or more | none set | 671 macros, 340,631 um² of footprint, on this release's RTL | `make synth` |
| Register-file tiles per engine | none set | 255 (182 of 128x64, 73 of 64x64), 68,211 um² | `make synth` |
| Synthesis, one engine, slow corner | 2.353 ns met | met, 12 ps spare, 371,392 cells | `make synth SYNTH_TOP=lsh_engine SYNTH_F=syn/lsh_engine.f` |
| Place and route by unit, WC and BC | routed, no DRC, no negative slack, equivalent | 16 unit runs pass, among them lsh_bf whole and lsh_engine whole at 64 lanes; regs, assembler, retry, sched, engine_ctrl, engine_tables, engine_unload, bf, intake and output ran on this release's RTL, cwbuf, top and three engine runs on release 1.2, and engine_llrmap and engine_records last ran on the release 1.0 RTL (doc/physical.rst, section 3.2) | `make pnr` |
| Place and route of the units changed in this release, WC and BC | routed, no DRC, no negative slack, equivalent | each passes at the first attempt: regs DRC 0, WC setup 845.9 ps, BC hold 23.9 ps; assembler DRC 0, WC setup 636.8 ps, BC hold 17.6 ps; retry at 8 slots DRC 0, WC setup 200.3 ps, BC hold 20.7 ps; sched at 16 queues DRC 0, WC setup 188.3 ps, BC hold 19.3 ps; engine_ctrl DRC 0, WC setup 517.9 ps, BC hold 19.4 ps; bf whole DRC 0, WC setup 774.0 ps, BC hold 18.4 ps; each equivalent | `make pnr PNR_UNITS=regs`, `=assembler`, `=retry`, `=sched`, `=engine_ctrl`, `=bf` |
| Place and route of the codeword buffer with its first-pass lane, WC and BC | routed, no DRC, no negative slack, equivalent | pass at the second attempt, with each bank's macros in a quarter of the core: DRC 0, WC setup 396.9 ps, WC hold 59.0 ps, BC setup 612.3 ps, BC hold 11.3 ps, 116 hold buffers, equivalent; the first attempt missed WC setup by 168.2 ps after the clock tree and was stopped in global routing | `make pnr PNR_UNITS=cwbuf` |
| Place and route of the whole block at 8 queues, 16 slots and 16 lanes | routed, no DRC, no negative slack, equivalent | routed, DRC 0, WC setup 274.5 ps and BC hold 12.7 ps spare, on the RTL before the buffer's first-pass lane was cut to the hard read; no equivalence proof after two attempts (packed stages unread), so failed; the open-tool proof that now serves this run was not run, as the block was not laid out again | `make pnr PNR_UNITS=top` |
| Gate level, top_smoke and reset from an unknown state | pass | pass, pass (synthesized netlist of this release's RTL, 1,137,222 cells) | `make gate` |
| Lint, Verilator -Wall and slang on the shipped top and every layout build | no warning unwaived | pass | `make lint`, `make lint-layouts` |
| Elaboration under chip rules | no latch, loop, undriven or multiply driven net | pass | `make elab` |
| Slot protocol model | no error | no error, 5,874,492 states | `make model` |

The macros of each unit, as `make synth` reports them, are listed below.

| Unit | Macros | Footprint | Kinds |
| --- | --- | --- | --- |
| intake | 8 | 2,889 um² | fakeram7_128x64 |
| retry | 2 | 6,774 um² | fakeram7_2048x39 |
| cwbuf | 80 | 174,602 um² | 60 fakeram7_256x256, 20 fakeram7_256x32 |
| each engine | 255 | 68,211 um² | 182 fakeregfile_128x64, 73 fakeregfile_64x64 |
| first pass | 35 | 9,831 um² | fakeregfile_128x64 |
| output | 36 | 10,112 um² | fakeregfile_128x64 |
| regs, sched, assembler | 0 | | |
| block | 671 | 340,631 um² | |

The synthesis slack is the synthesis tool's estimate of the layout. The
units that were placed and routed, their sizes and the misses are listed in
doc/physical.rst. `make accuracy` and `make fp-accuracy` run outside CI.
The last `make accuracy` ran in two parts on three processes (62 and 38
minutes), and the last `make fp-accuracy` took 40 minutes on three
processes. The long runs of `make test LONG=1` run before a release,
outside CI. Of them, top_fp_long, top_fp_throughput_long and
top_fp_mixed_throughput_long ran in the main simulator on the RTL of this
release and pass, and so does top_e2e_long. The other five long runs of
release 1.1 were not run again on this release, and top_fp_fairness_long
was not run.

## Build and test

The test command is `make test`. It runs every unit and top-level test in
both simulators and the Python model self-tests, and fails on any failure
not listed in dv/known_issues.txt. Every Verilator run also writes its line,
branch and cover-point data for `make coverage`. CI runs `.ci/run`, which
installs the Python packages it needs and runs `make -j$(nproc) -k ci`:
lint, elaboration, the tests of `make test`, coverage of their Verilator
runs, the proofs and the mutants. The checks that only a release needs run
in `make release` (lint of the layout builds, the protocol model, the
gate-level runs and place and route), which `.ci/release` runs after
installing rumur.

`make ci` runs two lanes and two phases, each a make of its own, and they
share the cores. The shared Verilator build of the top-level testbench is
made first at normal priority, and top_read_lost, the longest test, starts
on it at the first free job slot after that. The equivalence proof of mutant
007, which splits into 4,873 partitions and ran for about 20 minutes on a
loaded machine, starts beside that build. A build phase makes the other
Verilator builds, the vectors of every test and the first run of each
main-simulator image, which compiles the image. A run phase then starts
every other job, longest first: the other mutant proofs and the mutant runs,
the formal proofs, the slowest tests, lint, elaboration and the other tests.
The verdict of the mutants comes at the end, with the test count and
coverage. Both phases run at a lower priority than top_read_lost and the
proof of 007. Because no job of the run phase waits on another make, each
starts as soon as a core is free. CI keeps only the binary and log of each
Verilator build, and removes the copies of the mutants, the work folder of
each mutant proof that passes (about 400 MB for that of 007) and each
main-simulator image once the last run of its file list and top is done. The
run ends with the test count and the time from its start at which each stage
ended, which `make summary` prints again.

This schedule replaces that of the rehearsal of release 1.2, which ended in
3,039 s with its top-level Verilator builds done only at 2,313 s. One
rehearsal of `.ci/run` on the RTL of this release was started (fresh clone,
empty HOME, CI=true, 8 cores, with place and route of one unit at a time on
three threads beside it). Its build phase ended at 1,219 s, and at 2,900 s
the run phase was still going, with 48 test results, the five formal proofs,
eight of the nine mutant proofs and every mutant group ended and passed. Its end was not awaited, so the time of a whole
run on this schedule has not been measured. The table below gives the time
from the start of that rehearsal at which each stage it reached had ended.

| Stage | Ended at |
| --- | --- |
| top-level build of the long lane (Verilator) | 352 s |
| unit Verilator builds | 737 s |
| proof of mutant 007 | 1,053 s |
| top_read_lost, the longest test (Verilator) | 1,205 s |
| build phase (Verilator builds, vectors, first main-simulator runs) | 1,219 s |

| Target | Does |
| --- | --- |
| `make lint` | Verilator -Wall and slang on the shipped top, waivers in rtl/lint/waivers.vlt |
| `make lint-layouts` | the same on each build that a layout takes, with the waivers of rtl/lint/layout_waivers.vlt added (outside CI) |
| `make elab` | synthesis front end under chip rules: no latch, loop, undriven or multiply driven net |
| `make test` | all tests, both simulators |
| `make sim T=name SIM=main` | one test in one simulator (main or verilator) |
| `make coverage` | line, branch and cover-point figures of the last `make test` |
| `make formal` | the SymbiYosys proofs of formal/ at reduced sizes |
| `make mutants` | the deliberate one-line faults of dv/mutants/mutants.csv, each on a copy of the RTL |
| `make ci` | every check of CI, for `make -j` |
| `make release` | the checks of a release outside CI: `make lint-layouts`, `make model`, `make gate` and `make pnr` |
| `make test LONG=1` | adds the long runs: the three 700-job wear sets, the 712-job stall-profile set, the 400-job throughput run, the long fairness run and the long first-pass runs |
| `make accuracy` | use-case accuracy of the float model, the bit-exact model and the engine RTL, and the stall sets (outside CI) |
| `make fp-accuracy` | first-pass success rate of the model and the first-pass RTL at several raw bit error rates (outside CI) |
| `make model` | the Murphi slot protocol model (needs rumur, outside CI) |
| `make synth` | synthesis of the whole block at the slow corner, with flops and macros by unit |
| `make pnr` | place, route and equivalence of each unit (outside CI) |
| `make gate` | the synthesized netlist under top_smoke and from an unknown state (outside CI) |

The tools behind each step and their versions are listed in tools/README.rst.

## Documents

| Document | Content |
| --- | --- |
| doc/interface.rst | ports, formats, decode arithmetic, registers, statuses |
| doc/architecture.rst | units and the signals between them |
| doc/design_review.rst | faults found in the plan, their fixes and tests |
| doc/protocol_model.rst | the slot protocol model, its rules and counterexamples |
| doc/common.rst | RAM tiling and the duplicated-pointer repair rule |
| doc/verification.rst | coverage, formal proofs, control upsets, accuracy and mutants |
| doc/physical.rst | synthesis, layout, equivalence and gate-level results |
| include/lsh_regs.h | register offsets and fields for software |
| dv/known_issues.txt | failing tests, missed targets, weaknesses and features not yet built |
