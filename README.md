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
without the rebuild bit behaves as in release 1.3, apart from the repairs
below. The selectable 16 KiB
code is not started. No data corruption or hang is known. The misses and
weaknesses of this release are listed in dv/known_issues.txt.

This revision of release 1.4 mends faults seen at the ports. The read
command's tag leaves on a TID sideband, m_axis_rcmd_tid, and returns on
s_axis_sense_tid with a 14-bit epoch (TID is 19 bits, and bits 63:53 of the
read command are reserved). A slot never takes an epoch value again within
2^20 cycles, so a late copy of a sense packet that reaches the port within
2^20 cycles of its read is dropped as STALE, whatever its slot has done
since. A short first packet of a stage no longer leaves rows that later
packets merge without a write. Queue weights act on the min-sum engines,
and credits are scaled to the longest capped decode in place of being
clipped, on both the min-sum and the first-pass arbiters. A queue in debt
with no ready job pays back its debt by top-ups at the rate of its weight,
so weights also govern a queue that drains between its jobs. QCFG.WEIGHT
and QUANTUM refuse 0. The layout runs use minimum port delays of 0, so that
the budgets of neighbouring units compose.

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
  robin dispatch charged in engine cycles with credits scaled under the
  longest capped decode, debts kept and paid back at each queue's weight
  while it has no ready job, revocation of a loaded job for a queue that
  comes back to the engines, queue abort and a per-job watchdog.
- Retry walk over per-page-type tables of up to 16 stages, hard read plus 0,
  2, 4 or 6 strobes, and a 14-bit epoch per stage, paced so that a slot
  never takes an epoch value again within 2^20 cycles, so that sense data
  that arrives within 2^20 cycles of its read never merges into a later
  stage.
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

The figures below were measured at the specified clock of 425 MHz by the
make target named in each row. Targets are the specification's. Throughput
figures give the mean decoder iterations of their workload, which is a
3-bit soft-read mix. Every row was measured on the final RTL of 0a4e98b,
in the CI rehearsal below unless the row says otherwise.

| Quantity | Target | Measured | Make target |
| --- | --- | --- | --- |
| Engine cycles per iteration, team code table | about 280 plus stalls | 284.4 | `make sim T=engine_throughput SIM=verilator` |
| Engine cycles per eight-iteration codeword | 3,482 or fewer | 2,275 | `make sim T=engine_throughput SIM=verilator` |
| Block throughput, 48 jobs, soft mix | 1 GB/s | 1,071.3 MB/s, mean 8.04 iterations | `make sim T=top_throughput SIM=verilator` |
| Per-engine throughput, same run | 500 MB/s | 535.7 MB/s | `make sim T=top_throughput SIM=verilator` |
| Block throughput with a quarter of the decodes on neighbor stages | 1 GB/s (500 MB/s per engine) | 1,138.7 MB/s (569.4 per engine), mean 7.96 iterations | `make sim T=top_nbr_throughput SIM=verilator` |
| Light-queue share of engine cycles, every window of 256 decodes | 45% to 55% | 49.5% to 50.5% | `make sim T=top_fairness SIM=verilator` |
| Light-queue worst latency, NAND time excluded | isolated worst plus one capped decode (6,614 cycles) | 2,221 cycles | `make sim T=top_fairness SIM=verilator` |
| Same two figures, heavy queue's profile with stall detection (W = 3, M = 0) | 45% to 55%; bound 6,605 cycles | 49.0% to 51.0%; 2,274 cycles | `make sim T=top_fairness_stall SIM=verilator` |
| Same two figures, every heavy-queue job rebuilt from its stripe | 45% to 55%; bound 6,693 cycles | 49.7% to 50.9%, 15 member decodes in the measured run; 5,534 cycles | `make sim T=top_rb_fairness SIM=verilator` |
| Weighted shares of engine cycles, queues of weight 3, 1 and 1 kept backlogged with capped decodes, 200 decodes | each within 10% of its weight's share | 58.5%, 21.0% and 20.5% | `make sim T=top_sched_weights_three SIM=verilator` |
| Same, weights 3 and 1, one window of 160 decodes | 67.5% to 82.5% and 22.5% to 27.5% | 74.4% and 25.6% | `make sim T=top_sched_weights SIM=verilator` |
| Same, weights 3 and 1 and weights 3, 1 and 1, modelled engines, 1,200 and 1,500 decodes | each within 10% of its weight's share | 74.2% to 75.0% against 25.0% to 25.8%; 57.8% to 60.2%, 19.9% to 20.7% and 19.9% to 21.5% | `make sim T=sched_weights_3_1 SIM=verilator`, and sched_weights_3_1_1 |
| Light queue fed one job at a time and back in debt, heavy queue of capped decodes, QUANTUM 64, 1,024 and 4,096, heavy stall profile, light cap 1 | isolated worst plus one capped decode (3,045 to 3,064 cycles) | 2,721, 2,590, 2,539, 2,710 and 2,549 cycles | `make sim T=top_sched_light_wait SIM=verilator`, with _q64, _q4096, _stall and _cap1 |
| Shares of engine cycles with a light queue of one slot that drains between its jobs, beside a backlogged queue, capped decodes, 300 decodes, weights 1 and 7 (four seeds) and 1 and 3 | within 10% of its weight's share, the draining queue held to the upper limit and the backlogged queue to the lower (at most 13.75% and 27.5%, at least 78.75% and 67.5%) | 12.3% and 87.7% in each seed, light 12.1% to 12.9% in every window of 256 decodes; 24.3% and 75.7% at weights 1 and 3 | `make sim T=top_sched_drain_weights SIM=verilator`, with _seed2, _seed3, _seed4 and _w3 |
| Same on the first-pass engine, weights 1 and 7, 300 capped first passes | at most 13.75% and at least 78.75% | 12.7% and 87.3%, light 12.1% to 12.5% in every window | `make sim T=top_fp_drain_weights SIM=verilator` |
| Same in the scheduler unit testbench, weights 7 and 1, 1,600 jobs, min-sum decodes and first passes | 78.75% to 96.25% and 11.25% to 13.75% | 87.5% and 12.5% over 1,271 decodes in each; worst light wait 2,486 cycles against 8,816, at most 8 first passes ahead against 11 | `make sim T=sched_drain_share SIM=verilator`, and sched_fp_drain_share |
| Light-queue share of engine cycles at QUANTUM 4,096, above one capped decode | 45% to 55% | 49.6% to 50.1% | `make sim T=top_sched_share_q4096 SIM=verilator` |
| Decoding success at the float model's 90% point, 2,000 codewords, stall detection off and on (W = 3 with M = 0 and M = 16) | 88% or more on the RTL | 89.6% in each (float 89.2%), RTL equal to the bit-exact model on all 2,000 codewords with stall detection on, and on the 208 that the model fails with it off, the only ones the RTL runs there | `make accuracy` |
| Mean engine cycles of the 208 failing decodes at that point | reported | 2,274 with and without stall detection | `make accuracy` |
| Stall set at cap 32, RTL success with W = 0, W = 3 and M = 0, W = 3 and M = 16 | reported, RTL equal to the model | 100%, 100%, 99.95% (one decode that converges at iteration 17 stalls), equal on every codeword | `make accuracy` |
| Stall set of 2,000 codewords at a raw bit error rate of 0.024, cap 8 | reported, RTL equal to the model | 0% success under each profile, 0%, 7.05% and 16.4% stalled, mean engine cycles of failing decodes 2,274, 2,255 and 2,230 | `make accuracy` |
| First-pass throughput, mean 3 first-pass iterations | 2 GB/s | 2,894.9 MB/s, mean 2.99 iterations | `make sim T=top_fp_throughput SIM=verilator` |
| Soft min-sum throughput beside first-pass traffic | 1 GB/s (500 MB/s per engine), with 1 GB/s or more of first pass | 1,076.3 MB/s (538.1 per engine) beside 1,076.3 MB/s of first pass, half of the 2,152.5 MB/s of 96 jobs each way | `make sim T=top_fp_mixed_throughput SIM=verilator` |
| Light-queue share of first-pass engine cycles, every 256-decode window, and worst latency | 45% to 55%; bound 6,149 cycles | 48.8% to 51.3%; 5,613 cycles | `make sim T=top_fp_fairness SIM=verilator` |
| First passes of another queue ahead of a ready light first-pass job, capped heavy first passes, QUANTUM 1,024 | at most two | at most two over 28 light first passes | `make sim T=top_fp_wait_bound SIM=verilator` |
| Light-queue share of first-pass engine cycles, both queues backlogged, QUANTUM 1,024 and 64 | 45% to 55% | 54.3% and 53.1% | `make sim T=top_fp_share_cycles SIM=verilator`, and _q64 |
| First-pass success at several raw bit error rates, 2,000 codewords each | reported, RTL equal to the model | 90% succeed at 0.00246, RTL equal to the model on all 18,000 codewords | `make fp-accuracy` |
| Neighbor stage against the plain stage with the same victim reads, 2,000 coupled codewords | the neighbor stage succeeds on more, RTL equal to the model | neighbor 100.00%, plain 62.05%, RTL equal to the bit-exact model on every codeword | `make nbr-accuracy` |
| Rebuilt jobs over the wear sets, stripes of 3 to 16 entries, matching the model in every record, data write and counter | all | 24 of 24 in both simulators, 21 REBUILT over 198 member walks | `make sim T=top_rb_wear SIM=verilator`, and `SIM=main` |
| Same, long run | all | 120 of 120 (96 REBUILT, 24 OK, 1,016 member walks with 1,186 decodes) in Verilator, without coverage counters | `make test LONG=1` (top_rb_wear_long) |
| Long runs of use case 1 and beyond: three wear sets of 700 jobs, 712 jobs with stall profiles, 701 with first passes, 600 with neighbor stages, every record and data write matching the model | all | all pass in Verilator on 0a4e98b, without coverage counters | `make test LONG=1` (top_e2e_long, _2, _3, top_e2e_stall_long, top_fp_long, top_nbr_wear_long) |
| Long throughput and fairness runs | 1 GB/s; 45% to 55% and the latency bound | 1,477.5 MB/s (738.7 per engine) over 400 jobs; light share 49.3% to 50.2% and worst 5,359 cycles against 6,887 over 2,208 jobs; first pass 2,906.8 MB/s, mixed 2,762.5 MB/s, first-pass light share 49.0% to 51.4% and worst 5,422 against 6,175 | `make test LONG=1` (top_throughput_long, top_fairness_long, top_fp_throughput_long, top_fp_mixed_throughput_long, top_fp_fairness_long) |
| Synthesized block under top_smoke, and its reset from unknown flop values | pass | pass, both, on the netlist of 0a4e98b | `make gate` |
| Rebuild latency, grant to record, 3, 7 and 15 members, with NAND time and without | reported | 3 members 4,713 and 3,513 cycles (11.1 and 8.3 us), 7 members 10,591 and 7,923 (24.9 and 18.6 us), 15 members 22,109 and 16,345 (52.0 and 38.5 us), in Verilator in the CI rehearsal | `make sim T=top_rb_latency SIM=verilator` |
| Rebuild outcomes, broken maps, member walks, stops, faults, grant order and table changes, each record matching the model | pass | pass in Verilator in the CI rehearsal | `make sim T=top_rb_outcomes SIM=verilator`, with top_rb_maps, _members, _stops, _faults, _grant and _tables |
| Late copy of a sense packet that reaches the port within 2^20 cycles of its read, after 64 stages of its slot, six cases | copy dropped as STALE, the slot's new job ending with its own data | pass in each case, every copy within 59,349 cycles of the offer of its job, in Verilator in the CI rehearsal | `make sim T=top_sense_copy_late SIM=verilator` |
| Late copy of a sense packet 8 and 64 stages after its read, short first packets of a stage, WEIGHT and QUANTUM written with 0 | copy dropped as STALE; SENSE_MALFORMED and no BUF_PARITY; SLVERR and every job ends | pass in Verilator in the CI rehearsal | `make sim T=top_sense_epoch_wrap SIM=verilator`, with top_sense_short_first and top_zero_credit |
| Tables rewritten under traffic, queue abort, reset of each port, mixed-feature soak and control upsets of every unit, only the job in hand changed | pass | pass in Verilator in the CI rehearsal | `make sim T=top_tables_under_traffic SIM=verilator`, with top_abort_queue, top_reset_offer, top_soak_mixed, topupset_* and topnbr_phases |
| Success reported with a nonzero syndrome or a CRC-32C mismatch | never | never; every record of every top-level test is checked against the model | `make test` |
| Line coverage of the shipped RTL | 90% | 98.5% (5,694 of 5,779), in the CI rehearsal below | `make coverage` |
| Branch coverage of the shipped RTL | 90% | 97.2% (2,379 of 2,448), same runs | `make coverage` |
| Test-plan cover points hit | all | 162 of 162, same runs, the rebuild points of the retry, stripe and output checkers included | `make coverage` |
| Formal proofs at reduced sizes | every proof decided | 5 of 5 in the CI rehearsal: fifo_dup, sched_slots, sched_wdrr, sched_fp_wdrr (the deficit proofs bounded at 12 cycles) and retry_jobs | `make formal` |
| Mutants killed, proved equivalent or waived | 30, at most two waived | 40 killed and 2 waived of 51 rows, every row run in the main simulator in the CI rehearsal; of the 9 survivors left to proofs, 007, 012, 013 and 022 were proved on release 1.4, whose files of theirs have not changed, and the proofs of 028, 029, 032, 036 and 039 did not end on release 1.4 and were not made again, so those five stay unresolved (listed, doc/verification.rst, section 6) | `make mutants` |
| Synthesis, whole block, slow corner | 2.353 ns met | met, 19 ps, 1,212,150 cells, 202,749 flops, 681 macros, on 0a4e98b | `make synth` |
| Place and route by unit, WC and BC | routed, no DRC, no negative slack, equivalent | 16 of 16 unit runs pass on 0a4e98b with minimum port delays of 0 (doc/physical.rst, section 3.2) | `make pnr` |
| Place and route of the whole block at 8 queues, 16 slots and 16 lanes | routed, no DRC, no negative slack, equivalent | routed on 0a4e98b, DRC 0, WC setup 203.4 ps and BC hold 4.3 ps spare with minimum port delays of 0, but its open-tool equivalence had not ended when these figures were taken, as in the earlier attempts, so the run fails (listed) | `make pnr PNR_UNITS=top` |
| Lint of the shipped top and of every layout build | no warning unwaived | pass, pass (17 builds) | `make lint`, `make lint-layouts` |
| Elaboration under chip rules | no latch, loop, undriven or multiply driven net | pass, in the CI rehearsal | `make elab` |
| Slot protocol model | no error | no error, 5,874,492 states | `make model` |
| CPU time of a whole CI run, user and system with children | below 10,000 s | 11,894 s in the CI rehearsal below on a machine shared with other runs, so the target is missed (listed); 12,825 s in an earlier rehearsal on an otherwise idle machine, and 15,330 s before the Verilator builds moved to clang and the mutant runs to the main simulator | `.ci/run` |

Every throughput figure uses the team's code table,
dv/tests/cases/code_table.hex, which dv/model/lsh_code.py generates from its
default seed. Its 280 pairs place no information column in two consecutive
layers, and each layer lists first the columns that the next layers read and
last those that the layers just before it read. An engine releases one pair
a cycle, and an iteration costs one cycle a pair plus the cycles in which a
pair is held back, mainly while a column it reads still waits for the
write-back of an earlier layer. A table whose information columns sit in
consecutive layers ran at 403 cycles an iteration with its pairs ordered and
at 557 with them shuffled, and tables without such columns ran at 290 to
330, against 284.4 for the team's table.

The fairness rows of top_fairness, top_fairness_stall and top_rb_fairness
run use case 2 on a light queue (5) and a heavy queue (12), both of weight
1, with QUANTUM at 2,048. The light queue's QCFG gives a cap of 32 and a
reservation of 12, and the heavy queue's a cap of 32 and no reservation.
Both queues use profile 0 with a cap of 16 and a retry table of one hard
read at offset 0. Light jobs converge in 1 to 3 iterations and heavy jobs
fail at the cap. In the stall run the heavy queue uses a second profile with
W = 3 and M = 0, and its jobs stall, except those of one codeword of its
pool, which run to the cap. In the rebuild run the heavy jobs walk eight
hard reads (offsets 0, -4, 4, -8, 8, -12, 12 and -16) that all fail at the
cap, and are then rebuilt from a stripe of three entries whose two other
members converge at the first stage, so each heavy job gives ten decodes.
The testbench first runs 32 light jobs alone, which set the isolated worst
latency. It then feeds both queues, topping each up to 16 descriptors
accepted and not yet completed, with NAND latencies of 20 to 120 cycles and
no back-pressure on m_axi. The engine cycles of a decode are those the
engine reports at its end, from the start of the decode to its end, so loads
and unloads are not counted. The measured run starts after 48 decode ends of
the mixed feed (1,280 in the rebuild run) and holds 512 decode ends, and the
share is checked over every 256 consecutive ones. The latency of a light job
runs from the cycle it reaches the head of its queue's ready list to the
write of its completion record, and its bound is the isolated worst plus the
longest heavy decode in engine cycles.

The first-pass fairness row (top_fp_fairness) uses the same queues, QCFG
settings, QUANTUM and feed. Its jobs are of opcode 2 with a first-pass cap
of 16. The first passes of light jobs converge in 1 or 2 iterations, and
those of heavy jobs fail at the cap before the one-stage walk. The share
counts the cycles that the first-pass engine reports for each first-pass
decode, over windows of 256 first-pass decode ends after 48 of warm-up. The
latency runs from the head of the queue's first-pass ready list to the
record, and the bound allows two capped first-pass decodes.

The macros of each unit, as `make synth` reports them, are listed below.

| Unit | Macros | Footprint | Kinds |
| --- | --- | --- | --- |
| intake | 8 | 2,889 um² | fakeram7_128x64 |
| retry | 2 | 6,774 um² | fakeram7_2048x39 |
| cwbuf | 80 | 174,602 um² | 60 fakeram7_256x256, 20 fakeram7_256x32 |
| each engine | 255 | 68,211 um² | 182 fakeregfile_128x64, 73 fakeregfile_64x64 |
| first pass | 35 | 9,831 um² | fakeregfile_128x64 |
| output | 46 | 12,921 um² | fakeregfile_128x64, 10 of them the rebuild accumulator |
| regs, sched, assembler | 0 | | |
| block | 681 | 343,440 um² | |

The synthesis slack is the synthesis tool's estimate of the layout, and it
is not a margin (doc/physical.rst, section 2.2). The units that were
placed and routed, their sizes and the misses are listed in
doc/physical.rst. `make accuracy`, `make fp-accuracy`, `make nbr-accuracy`
and the long runs of `make test LONG=1` run outside CI, before a release.
On 0a4e98b, on a shared machine, `make accuracy` took 13 minutes on four
processes, `make fp-accuracy` 24 minutes and `make nbr-accuracy` 3
minutes, each on three processes. On the final RTL every
test of `make test` passed in both simulators: in Verilator in the CI
rehearsal, and in the main simulator there for the unit tests, top_smoke,
top_e2e_wear and top_rb_wear and outside CI for the other top-level tests
(219 of 219 results). The long runs
of `make test LONG=1` ran in Verilator only, and `make gate` ran on the
netlist of `make synth`.

## Build and test

The test command is `make test`. It runs every unit and top-level test in
both simulators and the Python model self-tests, and fails on any failure
not listed in dv/known_issues.txt. Every Verilator run also writes its line,
branch and cover-point data for `make coverage`. CI runs `.ci/run`, which
installs the Python packages and the clang compiler it needs and runs
`make -j$(nproc) -k ci`:
lint, elaboration, the tests, coverage of their Verilator runs, the formal
proofs and the mutant runs. The checks that only a release needs run in
`make release` (lint of the layout builds, the protocol model, the
gate-level runs, place and route and the mutant proofs), which
`.ci/release` runs after installing rumur.

CI aims at less than 10,000 s of CPU time (user and system, children
included), so that a machine of two cores ends it well within the two
hours that CI is given. The last rehearsal needed 11,894 s (listed).
It runs every test in Verilator, whose runs also give the coverage, and
runs in the main simulator the unit tests, three top-level tests
(top_smoke, top_e2e_wear and top_rb_wear) and the mutant rows. The C++ of
the Verilator builds is compiled by clang where it is installed (g++
otherwise), which took about a fifth less CPU time than g++ for a build and
for a run. The
main-simulator runs of the other top-level tests are made by `make test`,
and the equivalence proofs of the nine proved mutant rows by `make
mutants`, both outside CI. CI reports those rows as proved by `make
mutants` without running their proofs.

`make ci` runs two lanes and two phases, each a make of its own, and they
share the cores. The shared Verilator build of the top-level testbench is
made first at normal priority, and top_read_lost, the longest test, starts
on it at the first free job slot after that. A build phase makes the other
Verilator builds, the vectors of every test and the first run of each
main-simulator image, which compiles the image. A run phase then starts
every other job, longest first: the mutant runs, the formal proofs, the
slowest tests, lint, elaboration and the other tests. The verdict of the
mutants comes at the end, with the test count and coverage. CI keeps only
the binary and log of each Verilator build, and removes the copies of the
mutants and each main-simulator image once the last run of its file list
and top is done. The run ends with the test count and the time from its
start at which each stage ended, which `make summary` prints again.

The last rehearsal of `.ci/run` was made on a fresh clone of 323dee3,
which holds the final RTL of 0a4e98b and later documents, with an empty
HOME and CI=true, on 8 cores. The cores were shared with layout runs, the
long runs of `make test LONG=1` and the accuracy runs. It took 44 minutes
and 11,894 s of CPU time (11,644 user and 250 system, children included),
and passed all 337 test results, with elaboration, lint, the five proofs,
the mutant rows and coverage. Earlier rehearsals needed 12,825 s on an
otherwise idle machine and 10,969 s on a shared one, so the CPU time of one
run varies by about a sixth on this machine, and by every figure the
10,000 s aimed at is missed. No rehearsal pinned to two cores was made. The table below gives
the time from its start at which each stage of the last rehearsal ended.

| Stage | Ended at |
| --- | --- |
| top-level build of the long lane (Verilator) | 174 s |
| top_read_lost, the longest test (Verilator) | 673 s |
| block builds (Verilator) | 1,094 s |
| build phase (Verilator builds, vectors, first main-simulator runs) | 1,218 s |
| formal proofs | 1,519 s |
| elaboration, lint | 1,565 s, 1,601 s |
| mutants, tests, coverage | 2,642 s, 2,644 s, 2,650 s |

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
