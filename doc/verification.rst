==========================================
Lashio-LDPC Verification
==========================================

1 Testbench
===========

The block is verified by module-based SystemVerilog testbenches with
bus-functional models, against one transaction-level reference model in
dv/model. Unit tests sit beside each unit in dv, and the top-level tests in
dv/top, dv/topcfg and dv/topfair drive every port of lsh_top.

2 Coverage
==========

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
"Formal proof properties" at the end of the bound checker of its unit, so it
is checked in every simulation that binds the checker. The harnesses keep
ghost state of their own (a reference queue, slot owners, job ends), which
the checkers rebuild from the signals they see.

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
harness has one enable for the phase register of each slot, at most one in a
cycle, and assumes that the value loaded is not one-hot, since recovery is
specified for illegal states only.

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
               writes one record for each job end it took. Sense reports,
               decode results, verdicts, drops, aborts and history-cache
               answers are free, because the slot takes only those of its
               present epoch and phase. The watchdog deadline may be reached
               in any cycle, and the job-table and retry-table read data are
               free. The history cache is replaced by a module with the same
               ports and free answers.
============== =================================================================

3.3 Results
-----------

The proofs and their results from the last run of ``make formal`` are listed
below.

=== ================================================ =============== ================ ============== ============ ======= ========
No. Property                                         Unit            Size             Engine         Depth        Result  Time
=== ================================================ =============== ================ ============== ============ ======= ========
1   count equals pushes less pops, and pop_valid     lsh_fifo_dup    DEPTH 4, 3 and   smtbmc         unbounded    pass    15 s
    and push_ready follow it, through upsets                         8, WIDTH 4       bitwuzla       (k = 4)
2   every entry leaves at its turn with its own      lsh_fifo_dup    as above         as above       unbounded    pass
    data, so none is lost, duplicated or reordered                                                   (k = 4)
3   one upset of a pointer copy or the count in a    lsh_fifo_dup    as above         as above       unbounded    pass
    cycle is repaired in the next cycle, never                                                       (k = 4)
    fatal, and split copies are always flagged
4   a commit takes a slot that no job holds, and     lsh_sched       4 slots,         smtbmc         unbounded    pass    18 s
    the free set is the complement of the held                       4 queues,        bitwuzla       (k = 4)
    slots                                                            2 engines
5   one admission for each commit and each intake    lsh_sched       as above         as above       unbounded    pass
    pop, naming the committed slot                                                                   (k = 4)
6   slots used and each queue's holding equal the    lsh_sched       as above         as above       unbounded    pass
    slots held                                                                                       (k = 4)
7   a deficit never falls below minus one capped     lsh_sched_wdrr  4 queues,        abc bmc3       12 cycles    pass    132 s
    decode (C = 28,800 engine cycles)                                2 engines                       from reset
8   a deficit plus the charges of the queue still    lsh_sched_wdrr  as above         as above       12 cycles    pass
    on the engines never exceeds 5 C                                                                 from reset
9   a queue is charged only from a deficit of zero   lsh_sched_wdrr  as above         as above       12 cycles    pass
    or more, and every charge is at most C                                                           from reset
10  a slot is released only while held, once per     lsh_retry       4 slots, one     smtbmc yices   unbounded    pass    43 s
    job, after its end was taken by the output and                   result port                     (k = 4)
    its record written, with no read outstanding
11  every job ends once, and the output takes its    lsh_retry       as above         as above       unbounded    pass
    end once                                                                                         (k = 4)
12  a held job never returns to idle before its      lsh_retry       as above         as above       unbounded    pass
    release, across phase upsets, aborts and                                                         (k = 4)
    watchdog expiry
13  a job counts at most L decodes, L + 1 after a    lsh_retry       as above         as above       unbounded    pass
    control fault                                                                                    (k = 4)
14  a stopped job starts no stage and no decode      lsh_retry       as above         as above       unbounded    pass
                                                                                                     (k = 4)
=== ================================================ =============== ================ ============== ============ ======= ========

The time is that of the whole proof file, given on its first row, and was
measured with two proofs running in parallel on a shared machine. The
deficit proof is bounded, because neither k-induction with yices, bitwuzla,
boolector or z3 nor abc pdr decided the arithmetic invariant in runs of five
to ten minutes. Its 12 cycles from reset cover only a few charges and
refunds, not the long runs in which a deficit reaches its bounds, so the
bounds rest on the same properties in the scheduler tests. The retry proof
models a single result port, because the arbitration of the two engines'
results in lsh_retry passes one result per cycle to the slots either way.
The harnesses also assert strengthening invariants that tie their ghost
state to the slot and pointer registers, which the induction needs.

3.4 Bound on the decodes of a job
---------------------------------

The specification bounds the decodes of a job by the stages of its retry
table, and states no per-stage overhead in cycles. The bound proved on the
retry sequencer is therefore in decodes, not in cycles. A job of a table of
L stages (L taken as 1 when the table length is 0) counts at most L decodes,
and at most L + 1 when a control fault strikes after a counted decode,
because the recovery repeats that stage once. Each decode stops at the cap
of its profile. Once a job is stopped by an abort or its watchdog, it starts
no further stage and is sent to no further decode. The repeat of a stage
after a codeword-buffer parity error and the repeat of a decode after an
engine fault are not counted in decodes, and no proof bounds them. The time
a job spends waiting for sense data, for a ready list or for the output is
outside the bound, because it depends on the NAND channel and the other
jobs.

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
=========== ============================================ ============================== ================ ==========

The units below have no state register checked by lsh_fsm_check and no
lsh_dup_ptrs instance, so no upset of the specification's kind can be placed
in them: the codeword buffer, the register block and the unload of each
engine (u_unload). The event log of the register block, the output FIFO and
the unload FIFO of the engines keep one copy of each pointer.

The results of the four tests in both simulators are listed below. Each test
ran to the same cycle count in Verilator as in the main simulator.

================ ================ ================ ==============================================
Test             Main simulator   Verilator        Jobs, upsets and CTRL_FAULT records
================ ================ ================ ==============================================
topupset_retry   pass             pass             100 jobs, 20 upsets, 2 CTRL_FAULT
topupset_engine  pass             pass             165 jobs (55 aborted at their load), 26 upsets,
                                                   1 CTRL_FAULT
topupset_front   pass             pass             90 jobs, 28 upsets, no CTRL_FAULT
topupset_output  pass             pass             100 jobs, 26 upsets, no CTRL_FAULT
================ ================ ================ ==============================================

In topupset_retry jobs 3 and 48 ended CTRL_FAULT, each after the upset of
its queued slot and the recovery upset that follows it. In topupset_engine
job 13 was in hand of the run and drain upsets of engine 0's decode and
ended with CTRL_FAULT, as specified. In the same run the load of engine 0
drained 20 times and that of engine 1 41 times, and each of the 55 aborts
reached its engine while the load was reading rows. No job ended with
CTRL_FAULT in topupset_front or topupset_output, so every job of those runs
matched the model.

5 Decoding accuracy
===================

6 Mutants
=========
