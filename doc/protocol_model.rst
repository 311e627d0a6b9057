==========================================
Lashio-LDPC Slot Protocol Model
==========================================

1 Model
=======

The slot protocol between the scheduler, the retry sequencer, the assembler,
one engine and the output is model-checked in Murphi (model/slot_protocol.m).
The model holds two slots, two queues, three jobs, one engine with a loaded
and an active bank, a 2-bit epoch, a retry table of two stages and two reads
per stage (the hard read and one strobe). Sense packets come back from the
channel in any order, and each packet is taken in two steps, its first beat
and its last beat, so a stage can change while a packet is being merged.

Every unit handles the messages of its own state, and a message that a state
does not expect (a decode result, a verdict, a sense done or a ready-list
drop) fails the run. The disturbances below are drawn at any point, at most
two per run: an illegal state of the retry FSM while a stage is issued, a
codeword-buffer parity error on a decode, a watchdog expiry and an abort of
one queue. A duplicate packet from the channel is a separate switch.

2 Properties
============

The properties checked in every reachable state are listed below.

=========================================== ===========================================
Property                                    Check
=========================================== ===========================================
slot ownership                              a free slot holds no job, and a slot holds
                                            at most one job
packet merge                                a merged packet was issued by the slot's
                                            present job for its present stage start
job end                                     each job ends exactly once and gets exactly
                                            one record
data write                                  a job ends OK or DMA_ERROR only after its
                                            data write, and no other job writes data
slot release                                once per admission, only after the record,
                                            with no read in flight, and with no ready
                                            entry, engine bank, result or unload of it
read tracking                               the outstanding reads of a slot equal the
                                            reads of it on the channel or in the
                                            assembler
ready list                                  every entry names a job waiting for decode,
                                            with its present epoch
deadlock                                    every state other than the final one (every
                                            job ended, its record written, every slot
                                            free) has a successor that differs from it
=========================================== ===========================================

3 Results
=========

The model is built with rumur and its C compiled with -O2 -mcx16 (make
model). The run below is the design as specified in section 4.

================================ ============ ============== ==========
Configuration                    States       Rules fired    Result
================================ ============ ============== ==========
design                           5,874,492    15,983,172     pass
================================ ============ ============== ==========

The run takes about one minute. Rules 1, 3, 4 and 5 of section 4 have a
switch among the constants of the model. Each was switched off alone, and
every such run fails within 20,000 states. Rule 6 was found by an earlier
version of the model, whose scheduler took every stop. The failing traces
are given in section 5.

4 Design rules
==============

The rules below were fixed while the model was written. Rules 1 and 3 to 6
are needed, because a run without the rule fails. Rules 2 and 7
settle details that the model takes as given.

1. A stage starts only when its slot has no read outstanding. This holds for
   the first stage, the next stage, the reissue after a parity error and the
   restart after a control fault. The epoch has 3 bits and a job can start up
   to 16 stages plus restarts, so an older read still in flight could
   otherwise match the epoch of a later stage. With this rule no read of an
   older epoch is ever in flight, and the epoch check of the assembler only
   guards against faults of the channel.
2. The retry sequencer counts the outstanding reads of a slot. A packet
   report is a return when its epoch is the present one and a read is
   outstanding, whatever its strobe, so a repeated strobe stands in for one
   that never came, as in the sense done of the assembler. A report of any
   other epoch is not counted. The slot is released only with a count of
   zero.
3. A stage that is left before its sense is done (job end, abort, watchdog
   or control-fault restart) clears the expectation of the assembler with a
   strobe mask of zero. Otherwise a packet of the old stage merges while the
   restart waits for the reads to drain.
4. The assembler checks the expectation again when it reports a packet. A
   packet whose stage was left during its 148 beats is reported STALE and
   not merged.
5. A stop (abort or watchdog) ends a waiting or sensing job at once. A job
   on a ready list, in an engine bank or in the output ends when that unit
   lets it go. The scheduler drops a stopped ready entry when it reaches the
   head of its list and reports the drop. An engine returns a result with
   aborted set for a stopped bank. A decode that ended before the stop
   reached the engine is handled normally, and a converged one waits for
   its verdict. OK and DMA then end the job with its own status, because
   its data write has started, and CRC ends it with the stop's status.
6. The stop pulse is taken by the scheduler only for a slot on a ready list,
   and by the engine only for a job in one of its banks. A job whose decode
   result is on its way back is taken by neither.
7. The expectation of a stage is sent to the assembler before the stage's
   first read command leaves the block.

The channel must return every read exactly once. A duplicate from the channel
is counted as the return of the original, and the slot can then be freed
while the original is still in flight. No rule of the block can tell the two
copies apart, so no fix is made.

5 Counterexamples
=================

Each failing run below is a test case for the top-level testbench. The runs
are named by the rule of section 4 that was missing.

======== =================================================================
Rule     Trace
======== =================================================================
1        A stage issues its reads and the retry FSM is forced illegal
         while the hard read is held in the channel. The restart issues
         fresh reads with the next epoch, and two stage starts later the
         epoch wraps (1-bit epoch in this run). The held read then merges
         into the later stage.
3        A stage issues its reads and the retry FSM is forced illegal. The
         old expectation stays, and the first packet of the old stage
         merges while the restart waits for the reads to drain.
4        The watchdog of one job expires. A packet of another slot is in
         its first beats when that slot's retry FSM is forced illegal.
         Checked only at its first beat, the packet is merged into a stage
         that has been left.
5        The watchdog of a job expires while the job is on a ready list.
         Ended at once, its slot is freed and given to the next job while
         the stale ready entry is still queued.
6        The scheduler set its drop bit for a job whose decode result was
         on its way back. The bit stayed set after the job ended and would
         have dropped the ready entry of the slot's next job.
channel  The channel repeats a packet. The copy arrives first and is
         counted, the job is stopped and its record written, and the slot
         is freed while the original is still in flight.
======== =================================================================

6 Limits
========

The model leaves out the items below, which are covered by simulation.

- The cycle timing of the retry pipeline and the job-table read-modify-write.
- Weighted deficit round robin, reservations and caps (dispatch and
  admission choose any eligible queue or the lowest free slot).
- The history cache, malformed packets, a read that never returns and reset.
- A second engine, and tables of more than two stages.
- Runs with more than two disturbances.
- Livelock. Only stuck states are checked, and the model allows a loaded job
  to be revoked and dispatched again without limit.
