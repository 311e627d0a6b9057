==========================================
Lashio-LDPC Verification
==========================================

1 Testbench
===========

The block is verified by module-based SystemVerilog testbenches with
bus-functional models, against one transaction-level reference model in
dv/model. Unit tests sit beside each unit in dv, and the top-level tests in
dv/top, dv/topcfg, dv/topfair and dv/topsoak drive every port of lsh_top.
Every top-level build binds the checker of every unit, the deficit and
first-pass list checkers of the scheduler included, and the topcfg and
topsoak builds also bind the port checker lsh_top_checker.

2 Coverage
==========

2.1 Rule
--------

Line and branch coverage of the shipped RTL is measured by Verilator over
the whole test suite, and the cover points of the test plan are counted in
the same runs. The shipped RTL is every file that rtl/top/lsh_top.f lists,
without the checker modules (\*_checker.sv) and the macro simulation models of
rtl/macros. Testbench files are not counted. A line or a branch is covered
when any test hits it in any instance, unit tests included.

``make coverage`` reports the last ``make test`` and fails unless all of the
following hold:

- every Verilator result of the test list exists and has its coverage data
  file,
- at least 90% of the lines are covered,
- at least 90% of the branches are covered, counted apart from the lines,
- every cover point of section 2.4 was hit at least once.

2.2 Collection
--------------

Every Verilator build of ``make test`` is compiled with --coverage-line and
--coverage-user, and every run writes its own data file beside its result
(build/results/TEST.verilator.dat). The file is removed before the run, so a
test that stops before $finish leaves none and fails the check.
``make coverage`` merges the files with verilator_coverage and exports the
lines in lcov form. The report lists the exclusions, every shipped file with
its line and branch figures (lowest first), the lines and branches not hit
in each file below 90%, both totals and the hit count of every cover point.

Lines are the lines of the lcov export. Branches are the decision arms that
Verilator instruments: both arms of every if (an if without else included),
every case item and both sides of a ?: in a procedural block. The lcov
export of this Verilator (5.052) lists as branches only points that share a
source line, which leaves out case items and adds pairs of plain blocks, and
it reports no branch hits. The arms are therefore counted from the merged
data file, summed over instances.

2.3 Exclusions
--------------

An exclusion names a file, a line range and its reason in
dv/coverage/exclusions.txt. Every line and branch arm in the range is left
out, and ``make coverage`` prints how many of each it removes and fails on an
exclusion that removes nothing. The exclusions are summarized below.

=================================== ===== ======== ==================================================
Range                               Lines Branches Reason
=================================== ===== ======== ==================================================
rtl/common/lsh_ram_1rw.sv:35-120    49    31       constant functions that choose the macro tiling,
                                                   run only at elaboration
rtl/output/lsh_crc32c.sv:28-61      21    0        constant functions that build the CRC update
                                                   matrices, run only at elaboration
rtl/engine/lsh_dec_popcount.sv:32   1     0        guard for a partial last group, always true at
                                                   the engine's 256-lane width
=================================== ===== ======== ==================================================

2.4 Cover points
----------------

The cover points sit in bound modules, so the RTL carries none of them.
lsh_top_cover (dv/top) is bound into lsh_top in every top-level testbench,
and lsh_engine_cover (dv/coverage) into every lsh_engine, in the top-level
testbenches and in the engine testbench. The neighbor-stage points sit in
the checkers of the register block and the assembler, and their unit tests
(regs_map, assembler_neighbor) reach them. Multi-valued points are
covergroups with one bin per value, and single events are named cover
properties. Hits are read from the merged data file. The points are listed
below.

======================================== ==============================================================
Point                                    Event
======================================== ==============================================================
cg_top_status (12 bins)                  a completion record with each status code (Interface Specification, 6)
cg_top_profile (8 bins)                  a dispatch to an engine with each profile
cg_top_strobes (4 bins)                  a stage issued with 0, 2, 4 and 6 strobes
cg_top_full_table (16 bins)              each stage issued by a job whose retry table has 16 stages
cg_engine_band (4 bins)                  a schedule entry read for each band
c_converged_on_cap                       a decode that converges in the last iteration its cap allows
c_all_erasure_load                       a codeword load in which every bin present maps to channel value 0
c_interlock_stall                        a pair held back because an earlier layer's column is in flight
c_revoke_miss                            a revoke answered without the loaded job, which has started its decode
c_sense_for_aborted_job                  a sense packet for a slot whose job ended ABORTED
c_queue_disabled_reserved                QUEUE_ENABLE cleared for a queue that holds slots and a reservation
c_hcache_hit, c_hcache_miss              a history-cache lookup that hits, and one that misses
c_revoke_hit                             a revoke that takes the loaded job back
c_watchdog_expiry                        a job's watchdog expires
c_ring_full, c_ring_wrap                 a record held by a full ring, and RING_PROD wrapping to 0
c_axi_bresp_slverr, c_axi_bresp_decerr   a write response of SLVERR and of DECERR
c_data_burst_error                       a DMA_ERROR event of the output
c_record_write_error                     a RING_WRITE_ERR event of the output
c_event_* (11 points)                    each event code (Interface Specification, 7.3), from any unit
c_upset_fsm_* (7 points)                 FSM_ILLEGAL from the intake, scheduler, retry sequencer,
                                         assembler, each engine and the output
c_upset_ptr_* (3 points)                 PTR_REPAIRED from the intake queues and the Q FIFO of each engine
c_stall_row_first                        the stall rule's first row (iteration 1), with a stall window set
c_stall_row_zero                         the row for an iteration sum of 0
c_stall_row_progress                     the row for progress past the margin
c_stall_row_no_progress                  the row that counts an iteration without progress
c_stall_at_once                          a stall that ends the decode at the last layer of its iteration
c_stall_deferred_broken                  a stall that waited for an open clean run and ends where it breaks
c_stall_deferred_converged               a waiting stall overtaken by the run reaching 16 layers
c_stall_found_before_cap                 a stall found at iteration cap - 1
c_stall_window_at_cap                    the count reaching the window in the cap's iteration, no stall
c_retry_refused_code2                    a RETRY write with nbr set and strobe code 2, refused
c_retry_refused_code3                    a RETRY write with nbr set and strobe code 3, refused
c_retry_neighbor_accepted                a RETRY write of a neighbor stage accepted
c_neighbor_write                         a NEIGHBOR window write accepted
c_neighbor_merged_first                  a strobe-7 packet merged as the first counted packet of its stage
c_neighbor_merged_between                a strobe-7 packet merged after the first and before the last
c_neighbor_merged_last                   a strobe-7 packet merged as the last read of its stage
c_preset_stage_merged                    a packet merged in a stage with a preset neighbor bit
======================================== ==============================================================

2.5 Results
-----------

The figures below come from the rehearsal of .ci/run on the final RTL of
0a4e98b that the README gives. Its make test passed all 337 results, and
its coverage step read the data files of its Verilator runs and passed.

=========================== ============ =================================
Quantity                    Target       Measured
=========================== ============ =================================
Line coverage               90%          5,694 of 5,779 lines, 98.5%
Branch coverage             90%          2,379 of 2,448 branches, 97.2%
Cover points hit            every point  162 of 162
=========================== ============ =================================

The files with the lowest line figures in that run are listed below. The
behaviour left unreached is given where the missed lines were read, in
this run or, for the same figures, in an earlier one. The missed lines of
lsh_retry_slot.sv, lsh_dec_unload.sv, lsh_cwbuf_hold.sv, lsh_bf_decode.sv
and lsh_regs_counters.sv in this run were not read.

================================ ============ ============= ===========================================
File                             Lines        Branches      Not reached
================================ ============ ============= ===========================================
lsh_ram_1r1w.sv                  9/48         6/22          the kind-choice functions, which run only at
                                                            elaboration and, unlike those of
                                                            lsh_ram_1rw.sv, are not excluded
lsh_retry_slot.sv                271/288      130/142       not read
lsh_dec_unload.sv                114/118      55/61         not read
lsh_cwbuf_hold.sv                34/35        20/21         not read
lsh_dec_cnu.sv, lsh_dec_update   143/147,     41/44,        saturation of an APP value at +-APP_MAX
                                 136/139      48/50
lsh_bf_decode.sv                 121/124      54/55         not read
lsh_regs_counters.sv             41/42        13/14         not read
================================ ============ ============= ===========================================

The cost of the instrumentation was measured on one engine and one
top-level test, each built once with and once without the two coverage
options and run three times alternately. The machine was shared and heavily
loaded, so the CPU times below are the figures to use and the wall times
only show the order of magnitude.

======================== ========================== ==========================
Step                     With coverage              Without coverage
======================== ========================== ==========================
engine_hard build        110 s CPU (148 s wall)     85 s CPU (120 s wall)
engine_hard run          14.4 to 16.2 s CPU         26.2 to 28.2 s CPU
top_smoke build          680 s CPU (847 s wall)     448 s CPU (508 s wall)
top_smoke run            8.6 to 10.6 s CPU          8.3 to 10.5 s CPU
======================== ========================== ==========================

The instrumented builds take about 30% (engine) and 50% (top level) more
compile time. The top-level run costs a few percent at most. The
instrumented engine binary ran faster than the plain one in all three
pairs of runs, which the counters cannot explain and was not investigated
further.

3 Formal proofs
===============

3.1 Method
----------

The proofs run in SymbiYosys with the read_slang front end of Yosys. Each
unit is proved in its own harness in formal/, which instantiates the
unmodified RTL at reduced sizes, drives every input of the unit as a free
value, and limits those inputs only by the interface rules of the
neighbouring units. The harnesses use immediate assertions and assumptions,
because the front end takes no SVA sequence or implication. Every property
proved is also written as a concurrent assertion in a section titled
"Formal proof properties" at the end of a bound checker of its unit, so it
is checked in every simulation that binds the checker. The retry sequencer
has two such checkers, lsh_retry_checker for its slots, reads, history
cache and first pass, and lsh_retry_rebuild_checker for the rebuild and the
repeat bounds. The harnesses keep ghost state of their own (a reference
queue, slot owners, job ends), which the checkers rebuild from the signals
they see.

The scheduler, its deficit arbiter and the retry sequencer take their
queue and slot counts from lsh_pkg. The proof scripts define
LSH_SMALL_SIZES, which sets 4 queues of 4 descriptors and 4 slots and leaves
every other constant of the package as it is. The FIFO is proved with its
own parameters, and the engine count is a parameter of the scheduler
units.

Upsets are modelled with the abstract pass of Yosys. A free enable input of
the harness loads an arbitrary value into one chosen register at a clock
edge. The FIFO harness has one enable for each pointer copy and one for the
count, at most one of them active in a cycle and none in reset. The retry
harness has one enable for the phase register of each slot and one for the
state of the stage issue, at most one in a cycle, and assumes that the value
loaded is not one-hot, since recovery is specified for illegal states only.
The proof script names the phase bits of each slot in the flattened slot
register. The harness finds the phase field
in slot_state_t and stops the build when those bits no longer match, so a
change of the slot record cannot move an upset onto another field.

The retry harness admits jobs with the rebuild bit set or clear. The stripe
maps are not modelled. The map that a check reads and the entry that a
member start reads take free values in every cycle, and the harness keeps
the first answer of the map check of each job and assumes that every later
answer for that job is the same, because the map of a held bank and the
job's own die do not change. A usable answer names at least one member and
leaves at least one entry out. The member count M of a job is the number of
members in that answer, from 1 to 15.

``make formal`` runs every proof through formal/run_proofs.py, two at a
time, and fails unless every task of every proof reports a pass. A
counterexample, an undecided induction, a time-out or a tool error fails the
target. The results and run times of the last run are written to
build/formal/summary.txt.

3.2 Harness rules
-----------------

The rules assumed of the neighbours of each unit are listed below. Where a
rule concerns a signal of the unit itself, the checker asserts it in
simulation.

============== =================================================================
Harness        Rules assumed
============== =================================================================
FIFO           Reset is applied in the first cycle only. Pushes and pops are
               free.
Slots          The retry sequencer releases, readies and stops only a slot it
               was given and has not released, and readies no slot already
               listed. Intake, registers and engines are free.
Deficits       A context is read in the cycle after its grant and names the
               granted queue. A charge lands only in a free or freed bank. An
               engine starts a loaded job only after the decode before it has
               ended, and never starts and drops a job together. A revoke
               answers only a loaded job, and an end has a record to end.
               The credit of each queue (weight x QUANTUM) takes a free value
               in every cycle.
Retry          The scheduler admits only a released slot, and the output
               writes one record for each job end it took. A decode result
               names a job given to the scheduler and not yet returned, with
               the epoch it was given, and may come on either of two result
               ports in any later cycle with any flags. A result that is not
               taken stays on its port, and the two ports never name the same
               slot. The scheduler drops only a job it holds after a stop for
               it, never while a port offers its result. The output gives one
               verdict for each converged result, with its epoch. A read of
               the stage being issued returns only after its command has gone
               out, and that stage is reported done only after all its
               commands have gone out. Other sense reports, aborts and
               history-cache answers are free, because the slot takes only
               those of its present epoch and phase. The watchdog deadline
               may be reached in any cycle, and the job-table and retry-table
               read data are free. The history cache is replaced by a module
               with the same ports and free answers. Retry table lengths are
               written in the range 1 to 16, which the registers accept. The
               output gives one verdict for each final command, with the
               owner's epoch, and an output fault drops the owner's pass in
               hand with no verdict. A fault with the write begun comes only
               while the output holds the owner's final pass. Rebuild commands
               are taken in any later cycle, and map-check answers follow
               section 3.1.
============== =================================================================

3.3 Results
-----------

The proofs and their results from the last run of ``make formal`` are listed
below.

=== ================================================ =============== ================ ============== ============ ======= ========
No. Property                                         Unit            Size             Engine         Depth        Result  Time
=== ================================================ =============== ================ ============== ============ ======= ========
1   count equals pushes less pops, and pop_valid     lsh_fifo_dup    DEPTH 4, 3 and   smtbmc         unbounded    pass    7 s
    and push_ready follow it, through upsets                         8, WIDTH 4       bitwuzla       (k = 4)
2   every entry leaves at its turn with its own      lsh_fifo_dup    as above         as above       unbounded    pass
    data, so none is lost, duplicated or reordered                                                   (k = 4)
3   one upset of a pointer copy or the count in a    lsh_fifo_dup    as above         as above       unbounded    pass
    cycle is repaired in the next cycle, never                                                       (k = 4)
    fatal, and split copies are always flagged
4   a commit takes a slot that no job holds, and     lsh_sched       4 slots,         smtbmc         unbounded    pass    7 s
    the free set is the complement of the held                       4 queues,        bitwuzla       (k = 4)
    slots                                                            2 engines
5   one admission for each commit and each intake    lsh_sched       as above         as above       unbounded    pass
    pop, naming the committed slot                                                                   (k = 4)
6   slots used and each queue's holding equal the    lsh_sched       as above         as above       unbounded    pass
    slots held                                                                                       (k = 4)
7   a deficit never falls below minus one capped     lsh_sched_wdrr  4 queues,        abc bmc3       12 cycles    pass    124 s
    decode (C = 28,800 engine cycles)                                2 engines                       from reset
8   a deficit plus the charges of the queue still    lsh_sched_wdrr  as above         as above       12 cycles    pass
    on the engines or in the refund register never                                                   from reset
    exceeds 5 C
9   a queue is charged only from a deficit of zero   lsh_sched_wdrr  as above         as above       12 cycles    pass
    or more, and every charge is at most C                                                           from reset
10  each end or revoke is refunded in the next       lsh_sched_wdrr  as above         as above       12 cycles    pass
    cycle with its queue and amount, at most C, and                                                  from reset
    a queue in debt with a refund landing is neither
    topped up nor passed over by a pick
11  an empty queue holds no credit in the next       lsh_sched_wdrr  as above         as above       12 cycles    pass
    cycle, also from a refund that found it empty                                                    from reset
    at its end, and a top-up raises a queue with no
    ready job by its credit up to zero and never
    above
12  a first-pass deficit never falls below minus     lsh_sched_fp\_  4 queues,        abc bmc3       12 cycles    pass    88 s
    one capped first pass (C = 4,900 cycles), and    wdrr            2 held jobs                     from reset
    with the charges of the two held jobs and the
    refund register never exceeds 3 C
13  a queue is charged only from a first-pass        lsh_sched_fp\_  as above         as above       12 cycles    pass
    deficit above zero, every charge is at most C,   wdrr                                            from reset
    no third job is held, a top-up comes only with
    a free bank, and a charge of C from a deficit
    of at most C leaves no credit, and a top-up
    raises a queue with no first-pass job ready by
    its top-up up to zero and never above
14  a slot is released only while held, once per     lsh_retry       4 slots, three   smtbmc         unbounded    pass    188 s
    job, after its end was taken by the output and                   result ports     bitwuzla       (k = 4)
    its record written, with no read outstanding
15  every job ends once, and the output takes its    lsh_retry       as above         as above       unbounded    pass
    end once                                                                                         (k = 4)
16  a held job never returns to idle before its      lsh_retry       as above         as above       unbounded    pass
    release, across control upsets, aborts and                                                       (k = 4)
    watchdog expiry
17  a job counts at most L decodes, across control   lsh_retry       as above         as above       unbounded    pass
    upsets, aborts and watchdog expiry                                                               (k = 4)
18  a stopped job starts no stage and no decode      lsh_retry       as above         as above       unbounded    pass
                                                                                                     (k = 4)
19  a job is handed to the min-sum engines at most   lsh_retry       as above         as above       unbounded    pass
    L + 2 times, across parity errors, engine                                                        (k = 4)
    faults, aborted decodes, drops, control upsets,
    aborts and watchdog expiry
20  a job starts at most L + 2 stages of its walk,   lsh_retry       as above         as above       unbounded    pass
    across the same events                                                                           (k = 4)
21  a stage starts, and a job is handed out, only    lsh_retry       as above         as above       unbounded    pass
    for a held job that has not ended                                                                (k = 4)
22  a job is handed to the first-pass engine at      lsh_retry       as above         as above       unbounded    pass
    most 3 times and starts stage F at most 3                                                        (k = 4)
    times, across the same events
23  a job is handed out and starts stages at most    lsh_retry       as above         as above       unbounded    pass
    L + 2 times in all, plus 1 when its first pass                                                   (k = 4)
    ran to a counted result
24  only a job with rebuild set enters a rebuild     lsh_retry       as above         as above       unbounded    pass
    state, and only once its walk has counted L                                                      (k = 4)
    decodes
25  at most one job owns the accumulator, a job in   lsh_retry       as above         as above       unbounded    pass
    flight that keeps it until its end is handed                                                     (k = 4)
    on, and every rebuild command names the owner
    or releases the accumulator it held
26  a member walk counts at most L decodes, and a    lsh_retry       as above         as above       unbounded    pass
    job starts at most 2 x M member walks and                                                        (k = 4)
    counts at most 2 x L x M member decodes, with
    its grant and one restart as its only owner
    commands, and its record gives both counts
27  every rebuild state has its way out, as          lsh_retry       as above         as above       unbounded    pass
    section 3.5 lists                                                                                (k = 4)
28  properties 17, 19, 20 and 23 hold for rebuild    lsh_retry       as above         as above       unbounded    pass
    jobs, with the walk counted alone                                                                (k = 4)
=== ================================================ =============== ================ ============== ============ ======= ========

The time is that of the whole proof file, given on its first row, and was
measured with two proofs running in parallel on a shared machine, in the
CI rehearsal on the final RTL of 0a4e98b. The retry proof file has one
task, full. The deficit proof is bounded, because neither k-induction
with yices, bitwuzla, boolector, z3 or cvc5 nor abc pdr decided the
arithmetic invariant in runs of five to ten minutes. The floor and the
charge properties need the ceiling (property 8) in the induction, to rule
out a wrap of the deficit register, so they stay bounded with it. A trial
harness kept the charges of a queue in a ledger for each engine and checked
each property against the others of the cycle before. For queue 0, with
the deficits of the other queues left free, every property but the ceiling
was then 1-inductive within seconds. The step of the ceiling is a linear
inequality over sums of 28-bit values, which none of those solvers decided
in five minutes. The same step written in 21-bit arithmetic is decided at
once, but it needs a range lemma on the deficit that was not proved, so the
proof stays bounded. Its 12 cycles from reset cover only a few charges and refunds, not the long
runs in which a deficit reaches its bounds, so the bounds rest on the same
properties in the scheduler tests. The first-pass deficit proof is bounded
for the same reason, as k-induction with bitwuzla gave no answer in five
minutes, and its credit is a free input. The retry proof models two min-sum result ports and the first-pass result
port, so a result held on one port while another is taken is covered. Its
descriptors carry either opcode, and the first-pass port answers only the
jobs handed out with first_pass set. Control upsets of the retry
proof are upsets of a slot phase or of the stage-issue state. The harnesses
also assert strengthening invariants that tie their ghost state to the slot,
issue and pointer registers, which the induction needs. Those of the retry
proof include, for each job, the count of its hand-outs against its counted
decodes, its parity and fault marks and its engine hold, and the count of
its stage starts against the same marks and its open stage, for the first
pass and the walk apart and for the whole job. Because the parity and fault
marks belong to the job, a parity error and a fault can both fall in the
first pass, so the first pass can be handed out three times (a parity
error on its load, then a fault on the repeat).

After the first-pass sharing rule changed and lsh_sched was split, the
proofs of sched_slots.sby (properties 4 to 6) and sched_fp_wdrr.sby
(properties 12 and 13) were run again on their own and passed, in 35 s and
86 s. The retry proof (rows 14 to 28) was run on its own after the rebuild
was added. The other rows are from the last run of ``make formal``.

3.4 Bound on the decodes of a job
---------------------------------

The specification bounds the decodes of a job by the stages of its retry
table, and states no per-stage overhead in cycles. The bounds proved on the
retry sequencer are therefore counts of decodes and stages, not cycles. A
job of a table of L stages (1 to 16) counts at most L decodes, also when an upset strikes after a counted decode. A job
whose phase is lost while its converged decode awaits the verdict keeps
waiting for that verdict, and a stage is restarted only where no decode of
it was counted. Once a job is stopped by an abort or its watchdog, it starts
no further stage and is sent to no further decode.

The repeats that are not counted as decodes are bounded as well. A parity
error sets the job's parity mark and repeats the stage, and a control fault
or an engine fault sets its fault mark and restarts the stage or repeats the
decode, as section 10 of the specification lists. A second parity error or
a second fault ends the job, so each mark pays for one repeat. A job is
therefore handed to the engines at most L + 2 times and starts at most
L + 2 stages, with parity errors, engine faults, aborted decodes, drops,
upsets of the slot phase and of the stage issue, aborts and watchdog expiry
all free. Each hand-out runs at most one decode, which the engine stops at
the cap of its profile, so the engine time of a job is at most L + 2 capped
decodes. The time a job spends waiting for sense data, for a ready list or
for the output is outside the bound, because it depends on the NAND channel
and the other jobs.

Both bounds are reached. Bounded runs of the harness with either bound
tightened to L + 1, and with the job held to slot 0 without aborts, fail on
a table of one stage: at cycle 17 for hand-outs, after a parity error and
then an engine fault, and at cycle 12 for stage starts, after a parity error
and then an upset of the stage issue.

3.5 Bounds of a rebuild
-----------------------

A job with rebuild set walks its table as any other job, and the bounds of
section 3.4 hold for its walk (property 28). Its hand-outs and stage starts
are counted as walk until it enters its map check, and those of its member
stages are counted apart. A member stage takes its repeats from the same
parity and fault allowances, so the walk bound of L + 2 hand-outs and stage
starts also holds when the member stages are added to the walk.

A job with rebuild clear never leaves RBS_NONE and never owns the
accumulator (property 24). The accumulator has at most one owner, the job
granted last, which keeps it until its end is handed to the output. The
output sees an owner command, the member and final commands of that job and
then its release (property 25).

The member bounds follow from the owner commands. The grant sends one owner
command and a restart one more, and the proof shows that a job sends no
third. Each owner command starts a pass over the members of the map in map
order, and a pass starts each member walk once, so a job starts at most
2 x M member walks. A member walk ends after L counted decodes, which bounds
the member decodes of a job by 2 x L x M (property 26). The completion
record carries both counts, and they equal those of the harness.

Every job ends, because each rebuild state has a step due and every step is
bounded. For property 27 the harness asserts the following.

* A job in RBS_CHECK has its map check due or in flight, and every check is
  answered three cycles after its job-table read.
* A waiting job is granted within three cycles of the accumulator falling
  free, unless a job that was waiting has left meanwhile.
* The watchdog of a parked job is held, and an owner runs under
  REBUILD_WDOG until it is stopped, so an owner that makes no progress is
  stopped and ends once no unit holds it.
* An owner between member walks has a member left, and an owner in its final
  pass has walked every member.
* A queued job is on its way to an engine or held by one.

These are safety properties. With the bounds above and those of section
3.4, a job never stays in a rebuild state without a step due, and it takes
a bounded number of steps. The time a job waits for a unit, the job-table
port or the grant is left to those units and the other jobs, as for the
walk.

The proof runs at the sizes of section 3.1 with full map and table sizes,
that is 4 slots, 4 queues, maps of 16 entries (M from 1 to 15) and tables
of 1 to 16 stages. It leaves out upsets of the rebuild state, of the owner
register and of the output's passes. An output fault is a free input, so
the restarts it causes are covered, and upsets of the slot phase and of the
stage issue reach member stages as they reach the walk. The map contents
and the output's data path are free, so the proof says nothing of which
member is read or what is XORed. The induction takes about 2.5 minutes
with bitwuzla and took about 10 minutes with yices.

3.6 Case found by the proof
---------------------------

An upset of the stage-issue state could end the owner with its second
fault in the same cycle as its member start. The member start then set
RBS_MEMBER and PH_START on the ended job, and a slot is released only from
PH_ENDED, so the slot stayed held. A bounded run from reset reached this
state in 34 cycles with one job, after an output fault during a member
stage whose reads were still being sent. The member start and the final
command now leave a job that ended earlier in the same cycle as it is, and
the task full proves every property of the file.

4 Control upsets
================

The control upsets are run by the testbench of dv/top with the upset module
lsh_topupset bound into lsh_top (file list dv/topupset/tb_lsh_topupset.f).
Each test sends 90 to 110 jobs of the mixed wear set of the top-level tests
over four or eight queues, so that both engines decode throughout, and walks
a list of upsets written by dv/model/lsh_upset_tests.py, which takes the
slot phases from the encoding in lsh_retry_pkg. An upset waits until
its state register holds the named state, and at a falling edge writes an
illegal encoding into it: the state with its next higher bit also set
(rotated into bit 0 from the top), or all zeros for the idle state. A pointer
upset waits until its FIFO holds an entry and inverts the lowest bit of one
copy of one pointer, or of the count. The next upset is armed 1,500 cycles
after the event (400 for queue pointers). A slot phase that the encoding
may hold only during a recovery is upset at once after an upset of a queued
slot. A state that is not reached within 40,000 cycles fails the run.

The traffic alone never takes an engine's load into its drain state, which
needs a stop or a revoke during the load's row reads. topupset_engine
therefore sends, after every two jobs of its traffic, one job on a queue of
its own (queues 8 to 31 in turn) with dead cells and a first stage of one
hard read. When the testbench sees that job dispatched into an engine, it
writes the queue's bit to QUEUE_ABORT, so the stop reaches the engine while
the load reads its rows. Once ABORT_DONE of the queue is set, the testbench
clears it and sets the queue's QUEUE_ENABLE bit again. The testbench checks
at the dispatch that no other job of that queue is in flight, so the abort
ends that job alone, and the model ends it ABORTED with no decode. The
testbench keeps at most four jobs of each traffic queue outstanding, so
these jobs are sent all through the run. At the end QUEUE_ENABLE must read
back every queue, and ABORT_DONE and QUEUE_ABORT must read 0.

topnbr_phases sends 100 jobs over eight queues, 75 of them coupled victims
of page types 0 to 2, whose stage 0 is a neighbor stage, and the others
plain jobs of page type 3. Each of its slot and stage-issue upsets waits
until the slot in hand is in a neighbor stage. The upset module takes that
from the slot's stage and the neighbor stages of the job's retry table,
which the model writes beside the vectors, and never counts a stage F. The
run fails unless the issue, queued and verdict phases have each been upset
in a neighbor stage. In topnbr_upset the module checks at the assembler
upset that the packet in hand carried strobe 7 in TUSER. The packet is found
among the last beats accepted at s_axis_sense that did not end a packet, two
while tready is high and three while it is low, because the assembler holds
at most two beats that have not yet reached its packet state.

Every run checks the points below.

* The unit of the upset logs exactly one FSM_ILLEGAL or PTR_REPAIRED event
  on its event bus within 64 cycles, with the slot for a retry slot and the
  queue for an intake queue, and every such event is later read from ERRLOG.
  Any other FSM_ILLEGAL, PTR_REPAIRED or PTR_FATAL event fails the run.
* A pointer upset or an upset of an idle state changes no job, so every
  record, the data of every OK job and the read walk of every job must equal
  the reference model, as in the other top-level tests.
* After an upset of a busy state the job in hand may instead end with
  CTRL_FAULT, but only once it has been in hand of two upsets. For a retry
  slot, the stage issue and the assembler the job in hand is the one the
  state register names, and for an engine it is the job of the engine's next
  decode result with the fault flag set. A fault result from an engine with
  no busy-state upset pending fails the run. For the intake, the scheduler
  and the output every job accepted and not yet completed is taken as in
  hand, because their job is not visible from outside the unit.
* A job in hand that does not end with CTRL_FAULT must give the model's
  status, iters, stage, decodes and data. A stage that it reads again after
  the upset must use the model's offsets.
* For every job not ended by CTRL_FAULT the number of decode results without
  fault, abort or parity flag equals the decodes field of its record, so no
  job decodes twice.
* Every job completes exactly once, STATUS.SLOTS_USED and BANK_USE read 0
  at the end, and the DONE counter of every queue matches the model.
* Every job listed for an abort is dispatched and aborted, and every abort
  reaches ABORT_DONE within 4,000 polls of 16 cycles.

The table below lists every checked state register and every duplicated
pointer of lsh_top with the states upset, the test and the result in the
main simulator. Engine rows apply to both engines and stage rows to both
staging buffers of each engine.

=========== ============================================ ============================== ================ ==========
Unit        State register or pointer copy               States upset                   Test             Result
=========== ============================================ ============================== ================ ==========
Intake      u_intake.peek_state_q                        read, deliver, idle            topupset_front   pass
Intake      g_queue[q].u_ptrs wr_ptr_copy_a_q,           one bit of each, queues 0 to 3 topupset_front   pass
            wr_ptr_copy_b_q, rd_ptr_copy_a_q,
            rd_ptr_copy_b_q, count_q
Scheduler   u_sched.admit_state_q                        wait, pop, idle                topupset_front   pass
Retry       u_retry.slot_q[s].phase                      start, issue, sense, queued,   topupset_retry   pass
                                                         recover, verdict, ended, idle
                                                         (twice)
Retry       u_retry.u_issue.issue_state_q                table, expect, emit, idle      topupset_retry   pass
Retry       u_retry.slot_q[s].phase in a neighbor stage  start, issue, sense, queued,   topnbr_phases    pass
                                                         recover, verdict (twice)
Retry       u_retry.u_issue.issue_state_q in a neighbor  table, expect, emit (twice)    topnbr_phases    pass
            stage
Assembler   u_assembler.state_q                          body, head                     topupset_front   pass
Engine      u_ctrl.dec_state_q (decode)                  run, drain, report, idle       topupset_engine  pass
Engine      u_llrmap.state_q (load)                      read, tail, drain, idle        topupset_engine  pass
Engine      u_datapath.u_update.u_qfifo_ptrs             one bit of each copy and of    topupset_engine  pass
            wr_ptr_copy_a_q, wr_ptr_copy_b_q,            the count
            rd_ptr_copy_a_q, rd_ptr_copy_b_q, count_q
Output      u_output.g_stage[e].u_stage.buf_state_q[b]   fill, check, staged, drain,    topupset_output  pass
                                                         free
Output      u_output.u_records.state_q                   held, flight, settle, idle     topupset_output  pass
Output      u_output.u_writer.issue_state_q              data, idle                     topupset_output  pass
Buffer      u_cwbuf.g_engine_hold[e].u_hold.state_q      wait, idle (three times)       topupset_cwbuf   pass
Engine      u_unload.state_q (unload)                    read, drain, idle (twice)      topupset_unload  pass
First pass  u_bf.u_decode.state_q (decode)               syndrome, gap, iterate, drain, topupset_bf      pass
                                                         done (twice), iterate twice
                                                         on one job, idle
First pass  u_bf.u_load.state_q (load)                   issue, wait (twice), idle      topupset_bf      pass
First pass  u_bf.u_unload.state_q (unload)               read, flush (twice), idle      topupset_bf      pass
First pass  u_bf.u_walk.state_q (column view)            read (three times), clear,     topupset_bf_walk pass
                                                         finish, idle
Registers   u_regs.u_axil.write_state_q                  addr, data, exec, resp, idle   topupset_regs    pass
Registers   u_regs.u_axil.read_state_q                   exec, resp, idle               topupset_regs    pass
Registers   u_regs.u_window.access_state_q               send, idle                     topupset_regs    pass
Registers   u_regs.commit_state_q                        send, idle                     topupset_regs    pass
=========== ============================================ ============================== ================ ==========

The event log of the register block, the output FIFO and the unload FIFO
of the engines keep one copy of each pointer, so no pointer upset of the
specification's kind can be placed in them. The active state of the
buffer's hold FSM is not reached by full-length sense packets, which never
keep an engine read waiting 8 cycles, so topupset_cwbuf upsets only the
idle and wait states, and the unit test cwbuf_hold_upset upsets all three.

The results of the tests in both simulators are listed below. Each test
ran to the same cycle count in Verilator as in the main simulator.

================ ================ ================ ==============================================
Test             Main simulator   Verilator        Jobs, upsets and CTRL_FAULT records
================ ================ ================ ==============================================
topupset_retry   pass             pass             100 jobs, 20 upsets, 2 CTRL_FAULT
topupset_engine  pass             pass             165 jobs (55 aborted at their load), 26 upsets,
                                                   2 CTRL_FAULT
topupset_front   pass             pass             90 jobs, 28 upsets, no CTRL_FAULT
topupset_output  pass             pass             100 jobs, 26 upsets, no CTRL_FAULT
topupset_regs    pass             pass             90 jobs, 16 register upsets and 3 idle upsets
                                                   of other units, no CTRL_FAULT
topupset_unload  pass             pass             100 jobs, 12 upsets, no CTRL_FAULT
topupset_cwbuf   pass             pass             100 jobs, 17 upsets (5 of them engine 1's Q
                                                   FIFO pointers), no CTRL_FAULT
topupset_bf      pass             pass             160 jobs (120 of opcode 2), 23 upsets,
                                                   1 CTRL_FAULT (the second fault of one job)
topupset_bf_walk pass             pass             70 jobs (44 of opcode 2), 6 upsets, no
                                                   CTRL_FAULT
topnbr_phases    pass             pass             100 jobs (75 starting at a neighbor stage),
                                                   20 upsets, 3 CTRL_FAULT
================ ================ ================ ==============================================

In topupset_retry jobs 3 and 48 ended CTRL_FAULT, each after the upset of
its queued slot and the recovery upset that follows it. In topnbr_phases
jobs 11 and 47 ended CTRL_FAULT in the same way, and job 32 after the upset
of its slot in the issue phase and a stage-issue upset of the restarted
stage. In topupset_engine job 13 was in hand of the run and drain upsets of
engine 0's decode, and job 26 of the same two upsets of engine 1's decode,
and both ended with CTRL_FAULT, as specified. In the same run the load of
engine 0 drained 38 times and that of engine 1 22 times, and 54 of the 55
aborts reached their engine while the load was reading rows. Job 116, whose
load fault sent it back to its ready list as its queue was aborted, ended
ABORTED at its load with no counted decode, as the model gives. No job ended
with CTRL_FAULT in topupset_front or topupset_output, so every job of those
runs matched the model.

5 Decoding accuracy
===================

The engine must decode at least 88% of 2,000 codewords at the raw bit error
rate at which a floating-point decoder succeeds on 90%. A decode succeeds when
it converges to the transmitted codeword. make accuracy measures this on the
floating-point model, the bit-exact model and the engine RTL, all on the same
codewords.

5.1 Channel and decoders
------------------------

Each codeword carries random information bits and is sent over a binary-input
Gaussian channel. Seven reads at 0, +-0.3 sigma, +-0.6 sigma and +-0.9 sigma
place every bit in one of eight bins, as a 3-bit soft read does. The three
decoders are set up as listed below.

================= ===============================================================
Decoder           Setup
================= ===============================================================
floating point    exact LLR of each bin, layered min-sum, normalization 13/16,
                  cap 8 iterations
bit-exact model   the same LLRs scaled so that the strongest bin reads +-15 and
                  rounded to 5 bits, k = 13 and offset 0 at every iteration,
                  cap 8
engine RTL        lsh_engine in the engine testbench under Verilator, with the
                  tables of the bit-exact model
================= ===============================================================

5.2 Procedure
-------------

The search and the measurement run in the steps below.

1. A bisection on 200 codewords a point finds the rate near the
   floating-point 90% point.
2. Three sets of 2,000 codewords at 0.98, 1.00 and 1.02 times that rate are
   decoded in floating point, and the 90% rate is interpolated between them.
3. A new set of 2,000 codewords at the interpolated rate is decoded by both
   models. It is written as engine test vectors in runs of 50 codewords, and
   the runs go through the engine testbench in up to four processes.

The testbench compares every result with the bit-exact model (convergence,
iteration count, unsatisfied count, bin histogram and the decoded data), so
a codeword counts as an RTL success only when the RTL agrees with the model
on it and the model's decision is the transmitted codeword. The run fails on
any disagreement, on a missing result and on an RTL success rate below 88%.

5.3 Stall profiles
------------------

make accuracy also decodes the same 2,000 codewords with two stall
profiles, W = 3 and M = 0 (the documented profile) and W = 3 and M = 16,
in both models and in the engine RTL, and compares every result with the
bit-exact model, the stall flag included. For the mean engine cycles of
failing decodes without stall detection, the release 1.0 profile (W = 0)
runs on the RTL only for the codewords that its bit-exact decode fails,
because the others converge alike under every profile. ``--full-release``
runs the release 1.0 profile on the RTL for every codeword, and ``--rate``
takes a given raw bit error rate without the search.

5.4 Results
-----------

The last run gave the figures below. It ran the command of make accuracy
with four processes on a shared machine whose load average was 10 to 25.
It used 1,134 s of wall time for the final set (the search took 195 s),
with 1,747 s of model and 2,686 s of RTL processor time.

======================================= ==================
Quantity                                Value
======================================= ==================
raw bit error rate                      0.01780
codewords                               2,000
floating-point successes                1,784 (89.2%)
bit-exact model successes               1,792 (89.6%)
engine RTL successes, W = 3, M = 0      1,792 (89.6%)
engine RTL successes, W = 3, M = 16     1,792 (89.6%)
RTL equal to the model, each profile    2,000 of 2,000
release 1.0 profile, RTL on the 208     208 of 208 equal to the model
codewords that the model fails
decodes that stalled, either profile    0
mean iterations (bit-exact model)       7.22
mean engine cycles of failing decodes   2,274 with W = 0, 2,274 with each
                                        stall profile
======================================= ==================

No decode stalls at this point. With a cap of 8, the unsatisfied count of
a failing decode is still falling steeply at the cap, so count never
reaches 3, and the success rates and the cycles of failing decodes are
those of release 1.0. The final set above was run with
``--final-set-only`` at the rate of the search of the run in section 5.5,
which gives the same codewords as a searched run. It took 2,258 s on three
processes.

5.5 Stall sets
--------------

make accuracy runs two more sets in which decodes do stall. The first holds
the 2,000 codewords of the final set with the cap raised to 32. The second
holds 2,000 new codewords at a raw bit error rate of 0.024, above the
waterfall, with a cap of 8. Each set is decoded with stall detection off
(W = 0), with W = 3 and M = 0, and with W = 3 and M = 16, by the bit-exact
model and the engine RTL. The run fails when the RTL differs from the model
on any codeword in convergence, iteration count, stall flag or data. The
floating-point model is not run on these sets, and no success target is
set. A stall is counted as lost when the same codeword succeeds with
W = 0. ``--stall-sets-only`` and ``--final-set-only`` run either part
alone after the search.

The last run (``--stall-sets-only``, 3,700 s on three processes) gave the
figures below, with the RTL equal to the bit-exact model on 2,000 of 2,000
codewords in each of the six runs.

================== ============== =========== ======== ===== ================ ===========
Set                Profile        RTL success Stalled  Lost  Cycles, failing  Cycles, all
================== ============== =========== ======== ===== ================ ===========
use case 4, cap 32 W = 0          100.00%     0        0     none fail        2,009
use case 4, cap 32 W = 3, M = 0   100.00%     0        0     none fail        2,009
use case 4, cap 32 W = 3, M = 16  99.95%      1        1     3,132            2,008
0.024, cap 8       W = 0          0%          0        0     2,274            2,274
0.024, cap 8       W = 3, M = 0   0%          7.05%    0     2,255            2,255
0.024, cap 8       W = 3, M = 16  0%          16.40%   0     2,230            2,230
================== ============== =========== ======== ===== ================ ===========

With a cap of 32 every use-case-4 codeword converges, the slowest at
iteration 17. The profile with M = 0 never stalls there, and the profile
with M = 16 stalls one decode at iteration 11 that converges at iteration
17 without stall detection. At 0.024 no decode succeeds under any profile,
so stalls cost nothing there. They save 0.8% (M = 0) and 1.9% (M = 16) of
the engine cycles of failing decodes, because a stall is found only late
in a decode of eight iterations.

5.6 First-pass success rate
---------------------------

make fp-accuracy decodes 2,000 hard reads at each of several raw bit error
rates with the first-pass model and the lsh_bf unit testbench, and fails
when the RTL differs from the model on any codeword in convergence,
iteration count or data. The reads are codewords of the team's code with
independent bit flips, decoded with profile 0 of the system model (cap 16,
threshold magnitudes 3, 3, 1, 1, 0, then 1 and 0 in turn). No target is set.
The last run gave the figures below (2,425 s on three processes).

========== ========== ====================== ================ ================
Raw BER    Successes  RTL equal to the model Mean iterations  Miscorrections
========== ========== ====================== ================ ================
0.00050    99.85%     2,000 of 2,000         3.10             0
0.00100    99.10%     2,000 of 2,000         3.52             0
0.00150    97.40%     2,000 of 2,000         3.86             0
0.00200    94.40%     2,000 of 2,000         4.22             0
0.00225    91.95%     2,000 of 2,000         4.42             0
0.002375   90.75%     2,000 of 2,000         4.50             0
0.00250    89.60%     2,000 of 2,000         4.59             0
0.00300    82.15%     2,000 of 2,000         5.01             0
0.00400    54.80%     2,000 of 2,000         6.75             0
========== ========== ====================== ================ ================

90% of first passes succeed at a raw bit error rate of 0.00246, found by
interpolation between 0.002375 and 0.0025. The same uniform draws serve
every rate, so the error patterns are nested. That run ended as failed,
because 45 of its 180 chunk runs (Verilator seeds 6, 11, 14, 16 and 18)
stopped on a RAM checker at the first clock edge, before the testbench
gave its reset an edge. Each of them was run again at seed 1 and matched
the model, which the figures above include. The testbench now starts with
a reset edge, and make fp-accuracy was not run again.

5.7 Neighbor stage on coupled cells
-----------------------------------

make nbr-accuracy compares a neighbor stage with the plain stage that makes
the same victim reads, on 2,000 codewords written to coupled cells, in the
bit-exact model and in the engine unit testbench. Each victim page has a
programmed aggressor wordline of random data above it, whose cells raise
the victim's threshold voltages by up to 24 read-offset steps in proportion
to their programmed level (dv/model/lsh_coupling.py, cell setting of wear
0.05 and no retention). Both stages read the victim at offsets 0, -8 and +8.
The neighbor stage also reads the aggressor's page type 2 at offset 0 and
maps {neighbor bit, count}, while the plain stage maps the count alone.
Each stage uses its own table, derived from 2^18 cells of the same channel
by lsh_coupling.stage_tables (neighbor 7, -16, -16, -16, 14, -2, -11, -16,
plain 8, -7, -14, -16). The decode has cap 8 and k = 13/16 in every
iteration. The run fails when the RTL differs from the model on any
codeword or when the neighbor stage does not succeed on more codewords than
the plain stage. Its last run (2,212 s on three processes) gave the
figures below.

=============== ============ ========== ======================
Stage           Bit-exact    RTL        RTL equal to the model
=============== ============ ========== ======================
neighbor        100.00%      100.00%    2,000 of 2,000
plain           62.05%       62.05%     2,000 of 2,000
=============== ============ ========== ======================

The engine sees only bins and a table, so this run checks the gain of the
neighbor bins and the engine's decode of them. The reads, the bin merge and
the table choice of a neighbor stage are checked by the top-level tests.

6 Mutants
=========

The mutant table dv/mutants/mutants.csv holds 51 deliberate test bugs, one
line each. Rows 001 to 031 were drawn once with shuf across the units by
dv/mutants/draw.py, half in control logic and half in data paths. Later
draws by the same script only added rows. The draws of rows 032 to 045 and
050 to 055 were each limited with --range to the lines of one feature. Rows
032 to 035 are on the stall rule in rtl/engine/lsh_dec_stop.sv (seed 41),
rows 036 to 040 on the first-pass engine and the first-pass lines of the
scheduler and retry sequencer, and rows 041 to 045 on the lines that the
neighbor stage added or changed in the assembler, the register block and
the retry sequencer (seed 47, lines changed only in whitespace left out).
Rows 046 to 049 are on else-if heads, drawn across the units in one draw
(seed 53, section 6.2). Rows 050 to 055 are on the lines of the cross-die
rebuild (section 6.5). Each row gives the old text, the new text and the
test that must catch it.

``make mutants`` applies each row to a copy of the RTL and runs its test in
the main simulator. The rows of one test share one copy, in which each
mutated line is switched by +mutant=N, and that copy must pass its test with
no row selected before any row runs on it. The simulator compiles the image
of a copy once and loads it for every row, since the row is chosen at run
time. A row whose line is not a whole statement, continuous assignment, if
head or else-if head (017, 038, 041, 044, 050 and 052) builds alone. Each
copy has a build folder of its own, which holds its image. The copy, its
vectors and its image are removed once the outcomes of its test are
written, and its logs and results stay. A row is killed only by a failed check of its test, a bound checker's
assertion included, or by the testbench's cycle watchdog. A compile or
elaboration error is not a kill, and neither is a wall-clock time-out
(900 s a run). Compile errors are told from failures of the running test
by the pattern of the simulator's build messages, which is kept with its
commands in tools/. A row whose line has moved is found again by its text.

One row is run again on a copy of its own with ``make mutant-row-N`` (for
example ``make mutant-row-041``), which keeps the copy and its logs in
build/mutant-rows. ``MUTANT_SIM=verilator`` runs the mutants in Verilator
instead, where the builds collect no coverage.

A survivor is either proved equivalent to the source by
dv/mutants/equiv.py, which runs eqy beside the simulations in the same
target, or is a waiver of dv/known_issues.txt. Rows 006, 019 and 021 left
the table because their lines were gone.

Row 032 sets the reset value of best, which the first start of a decode
clears before any use. Its proof gives lsh_dec_stop the environment of the
decode control, in which the run is never raised before the first start
after reset, and lsh_dec_stop_checker asserts that rule in every engine and
top-level test. The same set-up does not prove row 034, a real fault of the
rule.

Row 036 sets the reset value of bad_q in lsh_bf_walk, which FP_UNUSABLE
takes only at the end of a walk. Its proof starts both copies from reset
in a wrapper, and keeps the walk state, its clear and finish steps, the
active and read-valid flags, bad_q and FP_UNUSABLE out of the name
matching, so they stay in the output partition of FP_UNUSABLE. That
partition is then proved by abc pdr, unbounded, and the proof sees that
every walk passes its clear state, which clears bad_q, before the finish
loads it.

6.1 Neighbor-stage rows
-----------------------

The rows of the neighbor stage, three of them in control logic, are listed
below with the check that failed on each.

==== ========= ======= =========================================== ==================== ===============================
Row  Unit      Kind    Fault                                       Test                 Failed check
==== ========= ======= =========================================== ==================== ===============================
041  assembler control a neighbor read adds 4 x bit + 1            assembler_neighbor   a_neighbor_no_carry of the
                                                                                        assembler checker
042  assembler data    neighbor_read_s4 inverted, so victim reads  assembler_neighbor   bins against the model
                       weigh 4 and the neighbor read 1
043  regs      data    the RETRY refusal taken on nbr or on a      regs_map             response to a legal RETRY write
                       strobe code above 1
044  retry     control the aggressor valid only when noagg is set  sched_retry_neighbor expectation mask and preset
045  retry     control a neighbor read issued without an aggressor sched_retry_neighbor expectation mask and preset
==== ========= ======= =========================================== ==================== ===============================

6.2 Else-if rows
----------------

The draws of rows 001 to 045 skipped every line that begins with end, and
with it every else-if head (end else if), so none of the 244 else-if heads
of the shipped RTL could be drawn. An else-if head is now a candidate line,
and on an if or else-if head the script keeps only faults that fall inside
the condition, so the head keeps its begin and the branch above it. The
commands of the earlier draws therefore no longer give their rows, because
the candidate lists have changed.

Rows 046 to 049 come from one draw with --else-if over rtl/top/lsh_top.f.
The files about to change were left out with --exclude: lsh_retry.sv,
lsh_retry_slot.sv and every file of the output unit, the register block
and the intake. The tests were named per unit on the command line before
the draw, with stall_random, engine_hard, retry_hcache_neighbor and
sched_fp_order for the files of the stall rule, the engine's update and
unload, the history cache and the first-pass scheduler. Three rows fell in the assembler's packet classes and one in the revoke
logic of the scheduler. Row 049 inverted the assembler's per-slot written
flag, which a count of the rows each stage has written has since replaced,
so its line is gone and the row has left the table. The other three are
listed below with the check that failed on each.

==== ========= =========================================== ================== ===============================
Row  Unit      Fault                                       Test               Failed check
==== ========= =========================================== ================== ===============================
046  assembler duplicate test inverted, so a first packet  assembler_random   event with none expected
               of a strobe is taken as a repeat
047  assembler epoch test inverted, so packets of the      assembler_random   event with none expected
               current stage are taken as stale
048  sched     a revoke's force cleared only by a pick     sched_revoke_force a_force_one_pick of the
               made while its queue is not eligible                           deficit checker
==== ========= =========================================== ================== ===============================

Row 048 was drawn for sched_retry and survived it, because in that test no
revoke's queue still had credit at the pick after its forced one. With the
fault the force stays up, so that queue takes every pick while it is
eligible. The deficit checker asserts a_force_one_pick, by which a revoke
gives its queue the next pick and no more. The test sched_revoke_force
(+mode=force, seed 14) runs queues 1 and 2 at weight 4, so a revoke's
queue is often eligible again before the next pick, and fails when this
never happens. On the present RTL it counted 21 forced picks in Verilator,
3 of them followed by such a case. Row 048 now names sched_revoke_force,
which fails at a_force_one_pick.

6.3 Outcomes
------------

The outcome of each row is listed below.

========= ================================= ===================================================
Outcome   Rows                              Means
========= ================================= ===================================================
killed    001 to 005, 008 to 011, 014 to    the named test fails on the mutant
          018, 020, 023, 025, 027, 030,
          031, 033 to 035, 037, 038,
          040 to 048, 050 to 055
proved    007, 012, 013, 022, 028, 029,     equivalent to the source by eqy (022 at 96-bit
          032, 036, 039                     rows, 032 in the decode control's environment,
                                            036 from reset)
waived    024, 026                          reset values that no port can show, reasons in
                                            dv/known_issues.txt
========= ================================= ===================================================

6.4 Runs on this RTL
--------------------

Every row was run on the present RTL in the main simulator through
``make mutant-checks``, without the proofs, and each gave the outcome of
section 6.3, the one that the Verilator runs of the last CI rehearsal gave
on the same RTL. Verilator was not run on the set again. Every kill was a
failed check or a cycle watchdog of the running test, and no copy failed to
compile. Each row was then run again on a copy of its own, and every outcome
was the same, so the rows of the shared copies ran with their own fault
selected. The whole set took 113 s on three cores and 333 s of CPU time
(313 s user and 20 s system, children included). A profile of ``make ci``
had counted about 3,900 s of CPU time for the same set in Verilator, nearly
all of it in the C++ builds of the copies.

Rows 001 to 045 were run on the RTL of the neighbor stage through the make
targets that ``make mutants`` calls, each against its named test in
Verilator, and each gave the outcome above. Rows 041 to 045 were all
killed, and every earlier row gave its former outcome. The report step of
``make mutant-checks`` passed on these outcomes. The proofs of rows 007,
012, 013, 032 and 039 were made again on this RTL and passed.

Rows 046 to 049 were run alone on the same RTL with
``dv/mutants/run.py --sim verilator --ids``, on the shared copies of their
tests, and the report step passed on their four outcomes. The shared copy
of sched_retry, built again with the new deficit checker, first failed with
no row selected as reset was released. tb_sched_retry left the scheduler's
first-pass inputs open, Verilator gave them random values, and the earlier
build had drawn them as zero. Those inputs are now tied off. The earlier rows
were not run again with the tie-offs and the new checks of section 6.2.

The proofs of rows 022, 028 and 029 were not made on that RTL, because at
the pace of the loaded machine they would have needed about two hours. The
proof of row 036 was made alone on the RTL of the first-pass changes
(dv/mutants/equiv.py --ids 036). In the rehearsal of CI on the final RTL of
this release, the proofs of rows 007, 012, 013, 022, 028, 029, 032 and 039
passed and every mutant group ran to its end, and the proof of 036 was
still running when the rehearsal was left, so ``make mutants`` has not been
seen to end as one target on this RTL.

6.5 Rebuild rows
----------------

Rows 050 to 055 are on the lines that the cross-die rebuild added to the
retry sequencer and the output (seed 53). The draw took every line of
lsh_retry_rebuild.sv, lsh_retry_stripe.sv and lsh_output_rebuild.sv. In
lsh_retry.sv, lsh_retry_slot.sv, lsh_retry_messages.sv,
lsh_retry_issue.sv, lsh_retry_hcache.sv, lsh_output.sv,
lsh_output_stage.sv and lsh_axi_writer.sv it took the lines added since the
release 1.3 RTL, each run of them as a --range. Lines changed only in
whitespace were left out, and so were those lines of the three modules
split out of lsh_retry.sv whose text the release 1.3 sequencer already
held. Four calls of the script with the one seed drew two control rows and
one data row on the retry sequencer, and one control row and two data rows
on the output. The script gives every row of a call the same test, so the
test of each row was chosen from the rebuild tests after the draw and
before any run.

The rows are listed below with the check that failed on each.

==== ====== ======= ============================================ ============== ====================================
Row  Unit   Kind    Fault                                        Test           Failed check
==== ====== ======= ============================================ ============== ====================================
050  retry  control every valid entry counts as the job's own    retry_stripe   map check answer against the model
                                                                                (no member, map not usable)
051  retry  control the parity entry counts as the data entry    retry_stripe   map check answer against the model
                    and the data entries do not                                 (map not usable)
052  retry  data    a slot asks for its map check only after     top_rb_maps    cycle watchdog at 400,000
                    the check was sent, so none is sent                         cycles, every job waiting after
                                                                                its walk
053  output control the pass checkpoints stay clear outside      output_rebuild verdict of the first final pass
                    reset                                                       (VERDICT_CRC for VERDICT_OK)
054  output data    hold_member_q set by reset                   output_rebuild no slot freed by an owner upset
                                                                                before the first rebuild
055  output data    the column count of a pass never advances    output_rebuild a_xor_column_once of the output
                                                                                checker
==== ====== ======= ============================================ ============== ====================================

Each row was run on the rebuild RTL with dv/mutants/run.py against its
test in Verilator. Rows 050 to 053 and 055 were killed by the tests as they
stood. The run of row 052, its build included, took 16 minutes to reach
the watchdog of the top-level testbench, then set at 4,000,000 cycles.
top_rb_maps now sets it at 400,000 cycles, and in the main simulator row
052 reaches it in under a minute.

Row 054 survived output_rebuild as drawn. A fault of the owner register or
the pass state frees the slot of the member pass in hand, and hold_member_q
says that a pass holds one. With the flag set by reset, an owner upset
before the first member after reset frees the slot that the unreset pass
register names, so a record of that slot could overtake its data write.
The row is therefore not equivalent, and output_rebuild gained a first
scenario in which the owner register is upset right after reset while a
plain job unloads on every source. It checks the fault pulse, the
FSM_ILLEGAL event, the verdicts and data of the plain jobs, and that the
rebuild frees no slot. The last check watches the slot-free pulse inside
lsh_output, because the slot that the fault names is not known before the
first pass. With this scenario row 054 is killed in Verilator and in the
main simulator, and output_rebuild and output_rebuild_seed2 pass in both.

The rows before 050 were not run again on the rebuild RTL.

7 Mixed-feature soak
====================

7.1 Stimulus
------------

top_soak_mixed runs the features that the other top-level tests take one at
a time together in one run. It uses the configuration testbench of
dv/topcfg with the storage-fault module of dv/top bound as well (file list
dv/topsoak/tb_lsh_topsoak.f). dv/model/lsh_soak_tests.py writes the vectors
from one seed, which also seeds the testbench. The test of the list runs
seed 51, and top_soak_mixed_sN runs seed N outside the list
(``make sim T=top_soak_mixed_sN SIM=main SOAK_SEEDS=N``).

Six queues with weights of 1 to 4, reservations of 0 to 4 and caps of 4 to
32 carry 100 jobs of the mixed wear set over all four page types and eight
profiles, so stages of a hard read and of 2, 4 and 6 strobes decode on both
engines. At seed 51 every channel of the block, the host's B and R
included, is stalled on 60% of the cycles and reads return 20 to 2,500
cycles after their command in any order. Other seeds take a stall level of
25%, 60% or 85% and a read latency of 5 to 400, 20 to 2,500 or 200 to 6,000
cycles from the seed. The ring of 16 entries is left full for 3,000 cycles.
The events below are placed in that traffic in the order listed.

===================== =============================================== ===============================================
Event                 Placement                                       Expected outcome
===================== =============================================== ===============================================
write errors          SLVERR and DECERR on the first data burst of    DMA_ERROR for the two jobs, RING_WRITE_ERR
                      two jobs, SLVERR on the record of a third       logged, the record still counted
table rewrite and     the inactive bank written whole, a QCFG weight  every job decodes with the bank that was
COMMIT, twice         and QUANTUM midway, while the other bank runs   active at its admission
slot phase upset      target's first-stage reads held at the upset    first stage reissued once with a new epoch,
                      and released 1,000 cycles later                 otherwise the model's result
pointer and           Q FIFO write pointer of engine 0, write pointer no job changed, PTR_REPAIRED and FSM_ILLEGAL
admission upsets      of queue 5, admission state of the scheduler    logged
watchdog              WATCHDOG of 8,000 while one held job is         TIMEOUT with no decode
                      admitted alone
buffer parity         every other job held at its reads until the     first stage reissued once, otherwise the
                      engines are idle, so the next load is the       model's result
                      target's first
queue abort           two jobs held at their reads, three running     held and queued jobs ABORTED, running jobs
                      free, three queued behind the cap of 6          their own result or ABORTED without data, a
                                                                      later descriptor QUEUE_DISABLED, then
                                                                      ABORT_DONE and the queue enabled again
every slot            32 jobs held at their reads after the traffic   SLOTS_USED reads 32
===================== =============================================== ===============================================

Every job has a history-cache index of its own, so the order in which jobs
end changes no walk. The jobs sent before a COMMIT are all admitted before
it, so the bank of every job is known.

7.2 Checks
----------

The run checks the points below, beside the port and ring checks of the
testbench and the bound checkers.

* Every record gives the model's status, iters, stage and decodes, every
  read the model's offset and every OK job the model's data with a matching
  CRC-32C in memory, apart from the allowed outcomes of the table above.
* The counters of the five queues that are not aborted equal the model's,
  and the counters of every queue equal the sums of its records.
* The event log holds only the codes of the events placed, each placed event
  is read from it, and at least two DMA_ERROR and one RING_WRITE_ERR are read.
* SLOTS_USED, BANK_USE, ABORT_DONE and QUEUE_ABORT read 0 at the end, and
  DISABLED sets once ENABLE is cleared.
* The run ends within 1,000,000 cycles, or the testbench's watchdog fails it.

7.3 Results
-----------

The runs below were made with the present test and testbench on a shared
machine whose load average was 13 to 40, so the run times are wall times
of the simulation alone and vary with the load. Seeds 51 and 58 are in the
test list, and seeds 59, 60 and 64 were run in the main simulator only.

==== ==================== ========== ====== ======== ========
Seed Stalls, read latency Simulator  Result Cycles   Run time
==== ==================== ========== ====== ======== ========
51   60%, 20 to 2,500     main       pass   181,484  118 s
51   60%, 20 to 2,500     Verilator  pass   181,484  157 s
58   85%, 200 to 6,000    main       pass   343,273  109 s
58   85%, 200 to 6,000    Verilator  pass   343,273  277 s
59   25%, 200 to 6,000    main       pass   149,998  184 s
60   60%, 20 to 2,500     main       pass   136,642  110 s
64   85%, 5 to 400        main       pass   354,077  171 s
==== ==================== ========== ====== ======== ========

Seed 58 first stopped at the parity event. A sense packet of another job
had begun before that job was held and ended after the quiet point, so that
job's load took the parity error and the target's stage was never
reissued. The quiet wait now counts a running packet as busy.

8 First pass
============

8.1 Tests
---------

The first-pass engine has a unit testbench of its own (dv/bf), which reads
vector programs written by the first-pass model (dv/model/gen_bf_vectors.py)
and checks every result and unload beat against them. The scheduler, the
retry sequencer, the codeword buffer and the output have unit tests of
their first-pass parts, and the top-level tests below run opcode-2 jobs
against the system model. The tests are listed below.

======================== ===================================================================
Test                     Stimulus and checks
======================== ===================================================================
bf_clean, bf_one_iter,   codewords clean at load (0 iterations), converging in one and in
bf_several, bf_cap       several iterations, reaching the cap
bf_thresholds, bf_caps   profiles with every threshold from -5 to 0, caps of 1 and 32
bf_stop_inflight         a stop with flippable columns within three columns behind it
bf_unusable              a column of weight five, two circulants of one column in a layer,
                         then a good table after ENABLE 0 and 1
bf_back_to_back          40 jobs back to back, each loading during the decode before it
bf_abort, bf_parity      stops while loading, loaded and decoding; parity errors on a load
bf_upset_decode, _load,  an illegal state of each FSM in mid-traffic, with a job in the
_unload, _walk           other bank
sched_fp_order, _fair,   first-pass dispatch, deficits and picks against a model in the
_abort, _mix, _s1        testbench, shares, drops, dispatch beside the min-sum one, and the
                         light job's wait
sched_fp_stop_window     stops in the cycle of the pop, of the context read, of a wait for
                         the engine and of the handshake, each job ended with no decode
sched_fp_end_order       a younger loaded job handed back unloaded while an older one waits
                         for its decode, each refund checked against the job that ended
retry_first_pass,        every first-pass outcome against a model in the testbench, and
retry_first_pass_mixed   1,500 jobs of both opcodes with phase upsets
retry_first_pass_flag    the first-pass flag and each of its copies inverted while sensing,
                         listed, decoding and waiting for the verdict, and the flag set
                         on a walk decode
cwbuf_first_alone,       the third lane alone, starved beside a merge stream and two engine
_starved, _parity        loads, and with parity errors
output_unit,             the third unload source, and unloads restarted behind a discard
output_unload_restart
top_fp_wear              141 jobs of both opcodes over the wear sets of use case 1: 33
                         first-pass successes, 56 recovered in the walk, a constructed
                         miscorrection and failures of every stage
top_fp_events            abort and watchdog in stage F and during the decode, a malformed
                         stage F packet, one and two parity errors, data write errors
top_fp_tables            first-pass profiles rewritten and committed under traffic, the
                         block disabled and enabled with and without a code-table write
top_fp_weight5           a column of weight five with opcode 1 only, then with opcode 2
top_fp_counters          QFPFAIL of every queue against the sum of the records
top_fp_history           a first-pass success leaves the history cache as it was
top_fp_throughput,       the figures of section 8.2
top_fp_mixed_throughput,
top_fp_fairness
======================== ===================================================================

8.2 Figures
-----------

The figures of the first pass, measured at the top level in the main
simulator, are listed below. Verilator gave the same figures.

============================================= ======================== ===================
Quantity                                      Target                   Measured
============================================= ======================== ===================
first-pass throughput, 160 jobs, mean 2.99    2 GB/s                   2,891.6 MB/s
iterations (top_fp_throughput)
min-sum soft throughput beside first-pass     1 GB/s, 500 MB/s per     1,105.1 MB/s, 552.6
traffic, 48 + 48 jobs                         engine, with 1 GB/s of   MB/s per engine,
(top_fp_mixed_throughput)                     first pass               1,105.1 MB/s first
                                                                       pass
light share of first-pass engine cycles, 257  45% to 55%               48.8% to 51.3%
windows of 256 decodes (top_fp_fairness)
light worst latency, NAND time excluded       6,149 cycles             5,613 cycles
(top_fp_fairness)
============================================= ======================== ===================

The mixed run counts every OK record in one window and has equal job
counts of each kind, so each kind's figure is half the block rate, a lower
bound for each. In top_fp_fairness both queues held a ready job at all 511
dispatches, and the latency bound is the isolated worst of 1,095 cycles
plus two capped first-pass decodes of 2,527 cycles. The top_fp_fairness
figures are those of its run after the first-pass sharing rule of section
5.7 of doc/interface.rst changed, which gave the same shares as before and
a worst latency of 5,613 cycles where the earlier rule gave 5,780, equal in
both simulators. In the
scheduler unit test sched_fp_s1, where the light queue comes back in debt to each of its
jobs, the worst wait of a light job beside its own decode is 9,921 cycles
against two capped first passes plus its load (10,014), and in sched_fp_fair
the capped queue's worst share of a 128-decode window is 54.7%, as under
the earlier rule.

9 Stops on the way to an engine
===============================

9.1 Assertions
--------------

A stop that meets a min-sum job between its pop from the ready list and its
handshake with an engine reaches neither the list nor the engine, which
takes stops from the cycle after the handshake. The scheduler keeps the stop
with the job and revokes the job once the engine holds it, before its decode
can start (Interface Specification, 5.8). The scheduler checker follows each
min-sum job by its slot from the pop to the handshake and marks it when a
stop names it in that time. The properties below hold from that handshake
until a revoke takes the job back.

========================== ===================================================
Property                   Rule
========================== ===================================================
a_way_stop_before_start    the engine reports no decode start
a_way_stop_revoke_hit      every revoke answer of the engine takes the loaded
                           job back
a_way_stop_dropped         the revoked job returns to its list cancelled, so
                           it leaves as a drop
c_way_stop_revoked         cover: a marked job taken back by a revoke
========================== ===================================================

The engine model of tb_sched_retry without +phases decodes a job from its
dispatch. It gives a job back to a revoke in the first 8 cycles of that
decode, in place of the engine's load of at least 148 cycles, because the
revoke would otherwise miss and the first assertion fire.

9.2 Top-level test
------------------

top_stop_window aims the registered stops of the retry sequencer at the
window, by a watchdog expiry and by an abort of the job's queue, for
min-sum and first-pass jobs. It sends 16 jobs one at a time, each on a queue
of its own, with a first stage of one hard read and a NAND latency fixed at
200 cycles, so that every job of a kind is popped as many cycles after its
admission as the one before it. The stop probe (dv/top/lsh_top_stop_probe.sv,
bound into lsh_sched) gives the testbench the cycle of each job's pop,
hand-over and stop.

The first two jobs of each kind measure the delays. The first is aborted 60
cycles after its pop, and the second has its watchdog set to expire 60
cycles after its pop, so both stops land in the load. The other six are
aimed at the cycles of the pop, the context read and the hand-over, three by
the watchdog and three by an abort. The test fails when a stop lands outside
the window of its job, when a measured delay differs from the first one, or
when a record differs from the model, which ends every job ABORTED or
TIMEOUT with no decode and no first pass. The delays measured are listed
below.

======================================== ========== ==========
Delay                                    Min-sum    First pass
======================================== ========== ==========
admission to pop                         365        366
abort write to stop                      6          6
admission plus WATCHDOG to stop          2          2
pop to hand-over                         2          2
======================================== ========== ==========

All 12 aimed stops landed in the cycle they were aimed at, in both
simulators. With the revoke for such a stop left out of lsh_sched_engines,
on a copy of the RTL, the run fails at its first aimed min-sum job, which
ends OK with one decode and writes its data, and a_way_stop_before_start
fires. With sched_bf_dispatch_stop held low, the first-pass jobs aimed at the
window end OK with fp_ran set.


10 Cross-die rebuild
====================

10.1 Stimulus
-------------

The rebuild tests run on the top-level testbench of dv/top, and
dv/model/lsh_rb_tests.py writes their vectors. A stripe is the same block,
page and codeword on every (channel, die) of its map. The data entries
hold random information parts with matching CRC-32C fields, and the parity
entry holds their XOR, so its codeword is the XOR of theirs. The job's own
cells take the dead setting, which no stage of the retry table recovers,
and every other entry draws a setting of use case 1 (fresh, worn,
retained, worn and retained, long retention). An entry is drawn again until
its walk from stage 0 matches, unless the test gives its cells. The member
pages join the page map of the NAND model, so a read at any offset on any
member senses the cells of that member.

The model numbers the stage runs of a job in issue order, stage F and the
walk first and then each member walk. For every rebuild job it writes the
members, mdecodes and restarted fields of its record and the (channel,
die) of each member run, and for a job whose map cannot be used the
entries it must never read. The NAND model takes a read of a member page
as a read of the job whose slot issued it. Every read is checked against
the (channel, die) of its run, its offset, its strobe order and its epoch,
and a read that names an entry of a map that cannot be used fails with a
message of its own.

Beside the checks of the other top-level tests, the testbench checks the
rebuild fields of every record, which must be zero for a job without the
rebuild bit, and the data of every REBUILT job against the model with its
CRC-32C in memory. A REBUILT job must write the codeword of its own page,
unless the model rebuilds other data, which it must then write. Each test
ends with the count of records of each status, the member reads of each
rebuild job and of the whole run, the neighbor reads of member runs, and
QREBUILT, QRBFAIL, DONE, FAIL, ITERS and RETRIES of every queue, all from
the model.

Every job and every member has a history-cache index of its own, except
where a test shares one on purpose, so the order in which jobs end changes
no walk. The model takes the iters field of a job that entered a rebuild
from its last decode, a member decode included, as section 3.5 of the
Interface Specification gives it, and decodes, stage and stalls from its
own walk.

10.2 Tests
----------

The tests are listed below. Each runs in both simulators. On a block
without the rebuild, every descriptor of them with the rebuild bit set is
refused or its job ends UNCORRECTABLE, so every test fails there.

================== ======================================================================
Test               Stimulus and checks
================== ======================================================================
top_rb_wear        24 jobs of both opcodes on 8 queues and page types 0 to 2, with 25% stall
                   cycles on every channel and reads of 40 to 1,500 cycles. The first phase
                   has stripes of 16, 8, 4 and 3 entries, and the second, after the maps are
                   committed to the other bank, 5, 6, 11 and 13. About 85% of the jobs are
                   on dead cells and rebuilt, a map chosen with a weight of its member
                   count, 10% have rebuild set and end OK in their walk with no member
                   read, and 5% have rebuild clear.
top_rb_wear_long   the same over four phases of 30 jobs, every stripe size from 3 to 16
                   (``make test LONG=1``)
top_rb_outcomes    REBUILD_MEMBER with a dead data member and with a dead parity member,
                   the members after it not read; a data member whose cells read as
                   another codeword with a CRC mismatch at stage 0 of page type 2, which
                   matches at stage 1; a data member whose cells read as its codeword XOR
                   a codeword that keeps the CRC matching, so the job ends REBUILT with
                   the lost codeword XOR that codeword; REBUILT with 2, 3, 4 and 5 data
                   entries; a parity member written for the rule of the other parity of N,
                   which converges at every stage without a match, for N of 2 and 3; a
                   rebuilt write answered SLVERR
top_rb_maps        one map for each rule a map can break (no parity entry, two, a
                   repeated place, the job's place missing, the job's entry marked
                   parity, no other data entry, which is also the stripe of two), each
                   ending BAD_STRIPE after the walk with no member read, one of them
                   with opcode 2; a map whose invalid entries carry the parity bit or
                   repeat a place, which are ignored; rebuild set with a walk that
                   succeeds on a broken map, rebuild clear on a usable map, and a
                   descriptor with smap set and rebuild clear
top_rb_members     members that fail the hard stage and match at stages with strobes; a
                   member on a block that jobs in flight share; coupled members that
                   match at neighbor stages with the aggressor read on their own die, and
                   a job with noagg set whose members read no aggressor
================== ======================================================================

In top_rb_members the jobs of the shared block run in a fixed order,
because a member and a job of the same (channel, die, block) and page
type share one cache entry. A first job ends alone and leaves its entry at
stage 1. A second job is admitted, reads that entry and is held at its
reads. The rebuild whose member lies on the block then starts that member
from the same entry and rewrites it at its match, a third job starts from
the member's entry, and only then is the second job released, so that its
entry is the one that a last job finds. Each of these starts shows in the
offsets of the first reads.

10.3 Stops, faults and grants
-----------------------------

The tests of this section place timed events in a rebuild. A module bound
into lsh_top (dv/toprbev) reads the events that
dv/model/lsh_rb_event_tests.py writes with the vectors, and places each at
a point of one job's rebuild: the start of the job's n-th member XOR pass,
its n-th member verdict of OK, or the first data burst of its final write.
There it writes QUEUE_ABORT, flips bits of the accumulator RAM, or deposits
an illegal encoding into the output's owner register, the output's pass
state or the retry sequencer's rebuild state. A REBUILD_WDOG expiry in an
XOR pass or in the final write is placed by moving the owner slot's
deadline to a few cycles ahead at that point, because no register value
places it reliably. Other cases hold the owner's
member reads in the NAND model, so that the owner stays in a member stage
while the program stops it or lets other jobs fail their walks and wait.

The model gives every record. A restart walks every member again, and the
members of these tests are fresh cells that match at the first stage of
page type 2 (a hard read at offset 0), so the second pass reads what the
first one read whatever the history cache holds. The record of a restarted
job counts the member walks and decodes of both passes. A job that ends
CTRL_FAULT or BUF_PARITY after its final write has begun has written part
of its data, so the bound module checks its record in place of the
testbench. Plain jobs of other queues run beside every case and must end
as the model gives, and the event log must hold exactly the events of the
case.

The tests are listed below. Each runs in both simulators.

================== ======================================================================
Test               Stimulus and checks
================== ======================================================================
top_rb_grant       two groups of waiters behind an owner held at its first member read:
                   two waiters of queue 3 beside waiters of three other queues, then
                   three of queue 3 beside six of five other queues; queue 3 is granted
                   alone before each group, so its last granted slot is known
top_rb_stops       abort of a waiting job (no member read); WATCHDOG shorter than a
                   wait, which must not expire while the job waits; abort and
                   REBUILD_WDOG expiry of the owner in a member stage, during a member's
                   XOR pass and during the final write (which completes REBUILT); with
                   WATCHDOG off, a member read that never returns ends its owner
                   TIMEOUT by REBUILD_WDOG, and both waiters are then granted and
                   rebuilt while that read is still held
top_rb_faults      one accumulator parity error (REBUILT, restarted), one in each pass
                   (BUF_PARITY) and one in the final write (BUF_PARITY at once); the
                   owner register upset once, twice and in the final write (CTRL_FAULT
                   at once); the output's pass state upset once; the retry sequencer's
                   rebuild state upset once, twice and in the final write (CTRL_FAULT
                   at once); two flips of one parity group in one accumulator row,
                   which parity misses and the final CRC check ends REBUILD_CRC
top_rb_tables      every banked table rewritten with another map and another first-stage
                   offset and committed under traffic while the owner is held at a
                   member read, a STRIPE write refused with SLVERR while the owner holds
                   that bank, jobs of the new bank rebuilt beside it; a queue disabled
                   while it holds a waiting job, which still completes, and a
                   descriptor for that queue completed QUEUE_DISABLED
top_rb_latency     three jobs alone on each of stripes of 4, 8 and 16 entries
================== ======================================================================

A grant shows on m_axis_rcmd as the first member read of the job granted.
The bound module keeps the queue granted last and the slot last granted for
each queue, from the grants it has seen, and takes the slots of the jobs
from their read commands. At each grant of a group it forms the round robin
of section 5.10 of the Interface Specification over the waiters not yet
granted and compares it with the job seen. It also checks the bound of
that section: a job waits behind at most one rebuild of each other queue
for each waiter of its own queue granted before it. A group whose queue
holds two waiters without a known last slot fails the check.

The five tests pass in both simulators on the first RTL of the rebuild. In
top_rb_grant all 14 waiters were granted in the order of the round robin,
the last one after eight rebuilds and the one in progress.

10.4 Figures
------------

top_rb_fairness (dv/topfair) runs use case 2 with every job of the heavy
queue rebuilt. A heavy job walks a table of eight hard reads that its cells
fail at the cap of 16 iterations, and is then rebuilt from a stripe of
three entries whose two members match at the first stage. The eight-stage
walk keeps the heavy queue backlogged: member decodes join the heavy ready
list behind the walk decodes, and the single accumulator holds the other
failed heavy jobs meanwhile. The heavy jobs in the block walk side by side,
so the first walks end only after about 1,030 decodes, and the measured
run of two windows of 256 decodes starts after 1,280. The test fails
unless the measured run holds member decodes. The figures of its Verilator
run in the CI rehearsal on the final RTL of 0a4e98b are listed below.

=============================================== ====================== ===================
Quantity                                        Target                 Measured
=============================================== ====================== ===================
light share of engine cycles, 257 windows of    45% to 55%             49.7% to 50.9%
256 decodes
member decodes in the measured run              1 or more              15
dispatches without a ready job of either queue  none                   none of 511
light worst latency, NAND time excluded         isolated worst plus    5,534 cycles
                                                one capped decode
                                                (6,693 cycles)
=============================================== ====================== ===================

top_rb_latency measures each rebuild from its grant, the first member read
on m_axis_rcmd, to its completion record, with read latencies of 50 to 400
cycles. The NAND time is the time during which a member read of the job is
outstanding. The members are fresh cells that match at their first stage.
The means of three jobs alone on each stripe size, from its Verilator run
in the CI rehearsal on the final RTL of 0a4e98b, are listed below at
425 MHz.

======== ======= ======================= =======================
Entries  Members With NAND time          Without NAND time
======== ======= ======================= =======================
4        3       4,713 cycles (11.1 us)  3,513 cycles (8.3 us)
8        7       10,591 cycles (24.9 us) 7,923 cycles (18.6 us)
16       15      22,109 cycles (52.0 us) 16,345 cycles (38.5 us)
======== ======= ======================= =======================

Without NAND time the figures grow by about 1,070 cycles a member, which
holds the load of 148 columns, a decode of two or three iterations, the
unload and the XOR pass of 132 columns. The rest, about 350 cycles, is the
final check and write of the accumulator and the record.

10.5 Results
------------

The runs below were made on the final RTL of 0a4e98b in the CI rehearsal.
Of these tests the main simulator ran only top_rb_wear, and both simulators
gave the same cycle count for it. The long run of make test LONG=1 on
0a4e98b had not ended when these figures were taken, so its row gives its
Verilator run on f1ba1fb.

================== ========= ========= ==========================================================
Test               Main      Verilator Jobs and member walks
================== ========= ========= ==========================================================
top_rb_wear        pass      pass      24 jobs, 21 REBUILT and 3 OK, 198 member walks with 224
                                       decodes, 910,101 cycles
top_rb_outcomes    not run   pass      11 jobs, 6 REBUILT, 4 REBUILD_MEMBER and 1 DMA_ERROR, every
                                       record, read and write equal to the model
top_rb_maps        not run   pass      12 jobs, 7 BAD_STRIPE with no member read, 2 REBUILT
top_rb_members     not run   pass      10 jobs, 6 REBUILT, 24 member walks, 7 neighbor reads of
                                       member runs, the shared entry at stage 1 with a tracked
                                       offset of -4, then -8 after the member's match
top_rb_wear_long   not run   pass      120 jobs, 96 REBUILT and 24 OK, 1,016 member walks with
                                       1,186 decodes, 4,813,891 cycles
================== ========= ========= ==========================================================

11 Queue weights and waits
==========================

11.1 Checks
-----------

The tests of this section run on the fairness testbench of dv/topfair. Their
vectors are written by dv/model/lsh_sched_tests.py, and they are registered
in dv/topsched/tests.mk. The testbench keeps every queue of a test fed with
up to 16 jobs in the block, or as many as the test gives, and follows the ready lists, dispatches, revokes
and decode ends of the scheduler's engine interfaces. Every record must match
the model, as in the other top-level tests. Lines after the first of the
settings file (fair.txt) choose the checks, which are listed below.

================== ==========================================================================
Check              Rule
================== ==========================================================================
weight share       Each queue's share of the measured decodes and of their engine cycles lies
                   within 10% of its weight's share of the weights (67.5% to 82.5% for weight
                   3 beside weight 1). Every queue holds a ready job at every dispatch of the
                   measured run.
light latency      From the end of a light job's last sense packet to its record, at most the
                   worst of the light jobs sent alone plus the longest heavy decode of the run.
                   The heavy queue holds a ready job at every dispatch of the measured run.
engine share       The light queue's share of the engine cycles in every window of 256 decodes
                   lies within 45% to 55%. Both queues hold a ready job at every dispatch of
                   the measured run.
first-pass wait    A light first-pass job waits behind at most two first passes of other
                   queues (section 5.7 of the Interface Specification). These are the ones
                   that the first-pass engine holds when the job becomes ready, except one that
                   ends in that cycle, and the ones dispatched before the job.
first-pass share   The light queue's share of first-pass engine cycles in every window of 256
                   first passes lies within 45% to 55%. A first pass of i iterations counts
                   148 (i + 1) cycles, with i taken from the model.
drain share        The light queue drains between its jobs, so it is held only to the upper
                   limit of the weight share check and the backlogged queue only to the lower
                   one. Both limits apply to the measured decodes, to their engine cycles and
                   to the engine cycles of every window of 256 decodes (at weights 1 and 7, at
                   most 13.75% and at least 78.75%). The backlogged queue holds a ready job at
                   every dispatch of the measured run. In the first-pass test the decodes are
                   first passes, counted as in the first-pass share check.
================== ==========================================================================

11.2 Tests
----------

The tests are listed below. In the min-sum tests every job has a one-stage
table with the hard read only. The light jobs of the latency tests converge
in one iteration, and the heavy jobs fail at the cap.

============================= ================ ===============================================================
Test                          Check            Stimulus
============================= ================ ===============================================================
top_sched_weights             weight share     queues 24 and 8 at weights 1 and 3, QUANTUM 600, every decode
                                               at cap 2 on a page that never converges, 160 decodes measured
top_sched_weights_three       weight share     queues 24, 8 and 17 at weights 1, 3 and 1 with caps of 8, 16
                                               and 8 slots, QUANTUM 200, 200 decodes measured
top_sched_share_q4096         engine share     queues 5 and 12 at weights 1, every profile at cap 4, QUANTUM
                                               4,096, light decodes of two or three iterations against capped
                                               decodes, two windows of 256 decodes measured after 48
top_sched_light_wait          light latency    light queue 5 of one slot, heavy queue 12, weights 1, every
                                               profile at cap 8, QUANTUM 1,024, 8 light jobs alone and 48
                                               decodes
top_sched_light_wait_q64      light latency    as top_sched_light_wait at QUANTUM 64
top_sched_light_wait_q4096    light latency    as top_sched_light_wait at QUANTUM 4,096
top_sched_light_wait_stall    light latency    QUANTUM 4,096, stall detection on the heavy profile (W = 1,
                                               M = 32), one heavy page in six at the cap and the others
                                               stalled
top_sched_light_wait_cap1     light latency    QUANTUM 4,096, the light profile at cap 1
top_fp_wait_bound             first-pass wait  opcode-2 jobs, every FP_PROFILE at cap 2 with thresholds of
                                               -1, weights 1, QUANTUM 1,024, light queue 19 of one slot
                                               whose first passes converge in one iteration, heavy queue 6
                                               whose first passes fail, 48 first passes
top_fp_share_cycles           first-pass share as top_fp_wait_bound with 8 slots for the light queue, 256
                                               first passes measured after 8
top_fp_share_cycles_q64       first-pass share as top_fp_share_cycles at QUANTUM 64
top_sched_drain_weights       drain share      light queue 24 at weight 1 with one slot and 4 jobs in the
                                               block, heavy queue 8 at weight 7 with 32 slots and 8 jobs in the
                                               block, every profile at cap 2, every decode capped, NAND reads
                                               answered in 1 to 4 cycles, QUANTUM 324, 300 decodes measured
                                               after 16
top_sched_drain_weights_seed2 drain share      as top_sched_drain_weights at QUANTUM 377
top_sched_drain_weights_seed3 drain share      as top_sched_drain_weights at QUANTUM 421
top_sched_drain_weights_seed4 drain share      as top_sched_drain_weights at QUANTUM 482
top_sched_drain_weights_w3    drain share      as top_sched_drain_weights at weight 3 on queue 8, QUANTUM 311
top_fp_drain_weights          drain share      opcode-2 jobs whose first passes run to the cap of 2 on every
                                               FP_PROFILE, light queue 19 at weight 1 with one slot and 4 jobs
                                               in the block, heavy queue 6 at weight 7 with 32 slots and 16
                                               jobs in the block, QUANTUM 419, 300 first passes measured after
                                               16
============================= ================ ===============================================================

In every drain test the light queue's next descriptor waits in the intake,
so it is admitted as soon as the job before it ends. The seeds differ in
QUANTUM and in the NAND latencies.

In top_sched_share_q4096, weight x QUANTUM exceeds C_max, so every credit
is shifted down to C_max or below (section 5.7 of the Interface
Specification). top_fp_wait_bound meets the conditions of the first-pass
wait bound of that section. Every heavy first pass runs to the cap of 2,
which all profiles share, and ends without a refund, and the light queue of
one slot returns owing less than its top-up.

11.3 Results
------------

The results of the Verilator runs in the CI rehearsal on the final RTL of
0a4e98b are listed below. The CPU time is that of the simulation alone, as
its log gives it, on a shared machine. The vectors are not counted, because
the logs do not time them.

============================= ======= ====== ============================================================
Test                          Result  CPU    Figures
============================= ======= ====== ============================================================
top_sched_weights             pass    23 s   74.4% and 25.6% of the 160 measured decodes and engine
                                             cycles for weights 3 and 1, against 67.5% to 82.5% and 22.5%
                                             to 27.5%
top_sched_weights_three       pass    31 s   58.5%, 21.0% and 20.5% for weights 3, 1 and 1, against 54%
                                             to 66% and 18% to 22%
top_sched_share_q4096         pass    80 s   light share 49.6% to 50.1% over 257 windows, 330 light and
                                             182 heavy decodes measured
top_sched_light_wait          pass    26 s   worst 2,590 cycles against 3,063
top_sched_light_wait_q64      pass    26 s   worst 2,721 cycles against 3,064
top_sched_light_wait_q4096    pass    26 s   worst 2,539 cycles against 3,063
top_sched_light_wait_stall    pass    21 s   worst 2,710 cycles against 3,064
top_sched_light_wait_cap1     pass    26 s   worst 2,549 cycles against 3,045
top_fp_wait_bound             pass    14 s   28 light first passes, at most 2 first passes of queue 6 ahead
top_fp_share_cycles           pass    34 s   light share 54.3% of the first-pass engine cycles
top_fp_share_cycles_q64       pass    34 s   light share 53.1% of the first-pass engine cycles
top_sched_drain_weights       pass    35 s   queue 24 12.3% and queue 8 87.7% of the 300 measured decodes
                                             and of their engine cycles, queue 24 12.1% to 12.9% per
                                             window of 256, against at most 13.75% and at least 78.75%
top_sched_drain_weights_seed2 pass    34 s   as top_sched_drain_weights
top_sched_drain_weights_seed3 pass    34 s   as top_sched_drain_weights
top_sched_drain_weights_seed4 pass    34 s   as top_sched_drain_weights, queue 24 12.1% to 12.5% per window
top_sched_drain_weights_w3    pass    34 s   queue 24 24.3% and queue 8 75.7%, queue 24 23.8% to 24.2% per
                                             window, against at most 27.5% and at least 67.5%
top_fp_drain_weights          pass    50 s   queue 19 12.7% and queue 6 87.3% of the 300 measured first
                                             passes and their engine cycles, queue 19 12.1% to 12.5% per
                                             window, against at most 13.75% and at least 78.75%
============================= ======= ====== ============================================================

The drain rows at weights 1 and 7 failed on the RTL before the mend of
section 5.7 of the Interface Specification, on which a queue with no job
ready, in dispatch or on an engine had a deficit of zero. Queue 24 then took
25.0% at weight 7 and at weight 3 alike, and queue 19 took 19.0% in the
first-pass test.

The fairness tests of use case 2 pass on the same RTL with the figures
below.

================== ======= ====== =================================================================
Test               Result  CPU    Figures
================== ======= ====== =================================================================
top_fairness       pass    123 s  light share 49.5% to 50.5% per window, worst light latency 2,221
                                  cycles against 6,614
top_fairness_stall pass    110 s  light share 49.0% to 51.0% per window, worst light latency 2,274
                                  cycles against 6,605
top_rb_fairness    pass    354 s  light share 49.7% to 50.9% per window, 15 member decodes measured,
                                  worst light latency 5,534 cycles against 6,693
================== ======= ====== =================================================================

11.4 Draining queue in the scheduler unit tests
-----------------------------------------------

Two tests of the scheduler unit testbench (dv/sched) measure a light queue
that drains between its jobs beside a backlogged queue. Queue 1 has weight 1,
one slot and no reservation, and its next job is sent 200 to 400 cycles after
its last one ends. Queue 0 has weight 7 and 8 slots and keeps jobs waiting
until the last light job ends. QUANTUM is 400, every profile has a cap of 2,
and every decode and first pass runs to it. Each queue's share of the cycles
of the decodes that end after the first light decode, up to the last light
decode, must lie within 10% of its weight's share, that is 78.75% to 96.25%
for queue 0 and 11.25% to 13.75% for queue 1.

The wait of a light job is bounded by the top-ups that repay its debt. A
light queue owes at most one capped charge (C_max, or C_Fmax in the first
pass), so it is eligible after n top-ups, the charge divided by the credit
of queue 1 and rounded up. Queue 0 gains n times its own credit in that
time. The tests are listed below.

======================== ===================================================================
Test                     Stimulus and checks
======================== ===================================================================
sched_drain_share        1,600 jobs, 160 of them light, min-sum decodes of 640 cycles on two
                         engines. Engine cycles of each queue, and the wait of every light job
                         from ready to decode start against (C_max + n x credit of queue 0) / 2
                         plus one decode, its load and 64 cycles.
sched_fp_drain_share     1,600 jobs, 160 of them light, first passes of 455 cycles. The light
                         first passes converge at the cap, the others fail and go on to a
                         min-sum decode. First-pass engine cycles of each queue, the
                         first-pass deficits against the testbench model in every cycle, and
                         the first passes of queue 0 ahead of a light job against two plus
                         (C_Fmax + n x top-up of queue 0) / C_Fmax, rounded up.
======================== ===================================================================

Both tests pass in both simulators on the final RTL of 0a4e98b. The
figures of their Verilator runs in the CI rehearsal are listed below.

======================== ======= ====== ===========================================================
Test                     Result  CPU    Figures
======================== ======= ====== ===========================================================
sched_drain_share        pass    11 s   queue 0 87.5% and queue 1 12.5% over 1,271 decodes, worst
                                        light wait 2,486 cycles against 8,816
sched_fp_drain_share     pass    20 s   queue 0 87.5% and queue 1 12.5% over 1,271 first passes,
                                        at most 8 first passes ahead of a light job against 11
======================== ======= ====== ===========================================================

12 Sense packets of a reused slot
=================================

The slot tests run on the top-level testbench of dv/top, with vectors
written by dv/model/lsh_slot_tests.py. Every slot but one is held by a job
whose read is never answered, so the jobs of a case run one after another in
the last slot, and the testbench checks from the read commands that they
share it. A late copy of a packet carries the TID of the read command that
the NAND model recorded for the original.

The test below checks the rule of section 5.3 of the Interface Specification
for a copy that reaches the port within 2^20 cycles of its read.

=================== ================================================ ===========================================
Test                Stimulus                                         Expected outcome
=================== ================================================ ===========================================
top_sense_copy_late page type 0 with the hard read alone, page types the copy dropped with one SENSE_STALE
                    1 and 2 with 16 and 15 hard-read stages, every   event, C ending with the model's record
                    cap 2 and reads answered in 1 to 4 cycles. Job   and its own data
                    A ends OK, four jobs fail 63 stages, job C
                    issues its hard read, and a second copy of A's
                    packet arrives before C's own packet and within
                    2^20 cycles of A's read. Six cases of
                    sense_copy_late.txt run in turn
=================== ================================================ ===========================================

Both slot tests pass in Verilator on the final RTL of 0a4e98b, in the CI
rehearsal. Their results are listed below.

==================== ======= ====== ==========================================================
Test                 Result  CPU    Figures
==================== ======= ====== ==========================================================
top_sense_copy_late  pass    128 s  six cases, every copy dropped as STALE and sent 59,285 to
                                    59,349 cycles after job A was offered
top_sense_epoch_wrap pass    35 s   C 8 and 64 stages after A, the copy dropped as STALE in each
==================== ======= ====== ==========================================================
