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
slot. A state that is not reached within 40,000 cycles fails the run. The
drain state of an engine's load is reached only by a stop or a revoke during
the load, which this traffic does not give, and an upset of a reading load
restarts it without passing there either.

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

The table below lists every checked state register and every duplicated
pointer of lsh_top with the states upset, the test and the result in the
main simulator. Engine rows apply to both engines and stage rows to both
staging buffers of each engine. A row reads pass when none of its upsets
broke a check, even where its test fails on another row. No job ended with
CTRL_FAULT in topupset_output, so every job of that run matched the model.
In topupset_engine one job took two decode upsets in a row and ended with
CTRL_FAULT, as specified. In topupset_front the job whose packet was open at
the body upset ends with CTRL_FAULT right after the head upset, which is
accepted only because the intake and scheduler upsets had taken it as in
hand.

=========== ============================================ ============================== ================ ==========================================
Unit        State register or pointer copy               States upset                   Test             Result
=========== ============================================ ============================== ================ ==========================================
Intake      u_intake.peek_state_q                        read, deliver, idle            topupset_front   pass
Intake      g_queue[q].u_ptrs wr_ptr_copy_a_q,           one bit of each, queues 0 to 3 topupset_front   pass
            wr_ptr_copy_b_q, rd_ptr_copy_a_q,
            rd_ptr_copy_b_q, count_q
Scheduler   u_sched.admit_state_q                        wait, pop, idle                topupset_front   pass
Retry       u_retry.slot_q[s].phase                      start, issue, sense, queued,   topupset_retry   fails: verdict reruns the stage,
                                                         verdict, ended, idle (twice)                    queued sends a second ready, issue
                                                                                                         leaves jobs that never end
Retry       u_retry.u_issue.issue_state_q                table, expect, emit, idle      topupset_retry   fails: idle set to 0 logs nothing
Assembler   u_assembler.state_q                          body, head                     topupset_front   fails: head set to 0 ends a job
                                                                                                         not in hand with SENSE_ERROR
Engine      u_ctrl.dec_state_q (decode)                  run, drain, report, idle       topupset_engine  pass
Engine      u_llrmap.state_q (load)                      read, tail, drain, idle        topupset_engine  fails: idle set to 0 faults the
                                                                                                         decoding job, drain not reached
Engine      u_datapath.u_update.u_qfifo_ptrs             one bit of each copy and of    topupset_engine  pass
            wr_ptr_copy_a_q, wr_ptr_copy_b_q,            the count
            rd_ptr_copy_a_q, rd_ptr_copy_b_q, count_q
Output      u_output.g_stage[e].u_stage.buf_state_q[b]   fill, check, staged, drain,    topupset_output  pass
                                                         free
Output      u_output.u_records.state_q                   held, flight, settle, idle     topupset_output  pass
Output      u_output.u_writer.issue_state_q              data, idle                     topupset_output  pass
=========== ============================================ ============================== ================ ==========================================

The units below have no state register checked by lsh_fsm_check and no
lsh_dup_ptrs instance, so no upset of the specification's kind can be placed
in them: the codeword buffer, the register block and the unload of each
engine (u_unload). The event log of the register block, the output FIFO and
the unload FIFO of the engines keep one copy of each pointer.

In Verilator the same results were seen. topupset_output passes with the
same cycle count as in the main simulator, and the three failing tests stop
at their first error, because the Verilator build stops on $error: job 22
rerunning its stage after the verdict upset (topupset_retry), the fault
result of engine 0 after its idle load upset (topupset_engine) and the
SENSE_ERROR record of job 8 (topupset_front).

5 Decoding accuracy
===================

6 Mutants
=========
