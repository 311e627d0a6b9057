==========================================
Lashio-LDPC Design Review
==========================================

1 Findings
==========

The plan was reviewed before design work by reviewers who had no part in
it. Each finding is a failing case worked through the plan. The table below
gives the case, its severity, the fix taken into the specification and the
test or run that covers it.

==== ========================================== ======== ============================================ ==========================
Ref  Failing case                               Severity Fix                                          Covered by
==== ========================================== ======== ============================================ ==========================
R1   A pair stalled by the interlock had         high     Each APP bank keeps its own rotation table,  engine_interlock
     taken its column rotation before the                 and the shift is formed when the interlock
     stall, and shifted data written since                releases the pair.
     in another rotation.
R2   After an early stop the next decode         high     Every decode end clears the pending bits     engine_midstop
     stalled on pending bits, or popped Q                 and flushes the Q FIFO and the reads in
     values left by squashed writes.                      flight.
R3   A watchdog expiry freed the slot while      high     Expiry acts as an abort of the one job,      top_cex_ready_timeout
     a ready entry or a decode still named                messages carry {epoch, slot}, and a slot is
     it, so the next job got a stale result.              freed only when every unit has released it.
R4   A slot freed with reads outstanding took    high     A slot leaves the free set only when its     top_cex_packet_in_flight
     a late packet into the next job once the             outstanding read count is zero. Sense data
     epoch had wrapped.                                   is dropped while the block is disabled.
R5   Two pointer copies that differ cannot       high     Each FIFO also keeps its occupancy count,    fifo_dup
     tell which one is right, and a fatal                 and the copy that agrees with the other
     stop lost every queue's jobs.                        pointer and the count is kept.
R6   A history-cache stage from another page     high     Entries carry the page type. A hit is        top_hcache_page_type
     type's table pointed past the job's                  limited to the last stage and the walk
     table, and a hit skipped early stages                wraps, with one decode per stage.
     for good.
R7   A restart from the stage checkpoint         high     Each FSM recovers only its job in hand from  sched_retry_faults
     after the job had ended wrote its data               a per-unit checkpoint, admission commits in
     twice, and an interrupted admission                  one cycle, and the job end is idempotent.
     lost its job.
R8   An uncharged prefetch let one credit        medium   A dispatch into the idle bank charges one    sched_retry_fair
     start two decodes.                                   capped decode, refunded on revoke.
R9   Holding writes until a layer's status       medium   Flips are found in the Update stage and      engine_throughput
     was known cost a bubble per layer.                   writes pass a fixed delay, so a stop
                                                          squashes the next layer's writes in place.
R10  The fairness test cannot keep a light       medium   The fairness and latency tests use hard      top_fairness   
     queue backlogged on 3-bit reads, since               reads and a light-queue reservation and
     the sense stream runs out first.                     check that both queues stay backlogged.
==== ========================================== ======== ============================================ ==========================

2 Second review
===============

A second reading of the plan and the requirements found the cases below. Each
held for the plan and is settled in the specification.

==== ========================================== ======== ============================================ ==========================
Ref  Failing case                               Severity Fix                                          Covered by
==== ========================================== ======== ============================================ ==========================
S1   The re-check at decode end revoked a        high     The re-check leaves out the loaded job's     sched_s1       
     loaded light job again and again in                  charge and revokes only for a queue whose
     favour of a heavy queue, until the                   last decode started earlier.
     light job timed out.
S2   Clearing the enable to load a code table    high     Clearing ENABLE stops intake and admission   top_disable_in_flight
     dropped the sense data of jobs in                    only. DISABLED, the code-table unlock and
     flight, which then timed out and left                the sense drop follow once no slot is used.
     their slots quarantined.
S3   A commit on an idle block left the new      medium   COMMIT flips the active bank in the cycle    top_commit_idle
     bank inactive, so the next update wrote              of the write.
     into it and a job latched half a table.
S4   A descriptor accepted in the first cycle    medium   s_axis_desc is ready only while ENABLE is    top_reset_first_cycle
     after reset was completed into a ring                set, and ENABLE needs a programmed ring.
     that software had not yet programmed.
S5   A data burst answered with an error was     high     The verdict waits for every data B response  top_dma_error
     still reported as a success.                         and an error ends the job with DMA_ERROR.
==== ========================================== ======== ============================================ ==========================

3 Stall detection review
========================

Stall detection was added after release 1.0, and the plan's section on it
was reviewed the same way, by a reviewer who had no part in it and had the
requirements, the plan and the specification of release 1.0. The cases
below use the notation of section 4.5 of the interface specification, with U
listed per iteration. Each is settled in the specification.

==== ========================================== ======== ============================================ ==========================
Ref  Failing case                               Severity Fix                                          Covered by
==== ========================================== ======== ============================================ ==========================
T1   Cap 8, W = 3, M = 0, U = 60, 6, 6, 7, 7.    medium   A stall found while a run of clean layers    stall_deferred,
     Layers 0 to 2 of iteration 5 fix the                 is open takes effect at the first layer      engine_stall
     last wrong bits and layers 3 to 15 are               that breaks the run, and a run that reaches
     clean, but count reaches 3 and the                   16 layers first stops the decode as
     decode ended as stalled one layer run                converged.
     short of converging.
T2   M = 8, W = 3, cap 16, U = 300, 40, 7, 5,    medium   The margin is min(M, floor(best / 2)), so a  stall_margins,
     3, 2. Once best is 7, U + 8 < 7 never                fall to half of best always counts as        top_stall_wear
     holds, and a converging decode stalled               progress. The accuracy run includes a
     after iteration 6.                                   profile with M > 0.
T3   M = 10, W = 3, U = 100, 95, 92, 89 is       medium   best is the U at the last clear of count,    stall_rows,
     progress by the table and a stall by the             rows are taken first match, and the U = 0    stall_zero
     text, and with M = 0, W = 2, U = 40, 30,             row comes before the margin row.
     45, 0, 5, 8 the outcome depended on
     the order of the rows.
T4   Profile tables are not reset and every      medium   W and M sit in the profile word that holds   topcfg_stall_rewrite,
     profile word is in use, so fields in a               the cap, which every profile load writes,    regs_map
     new word would hold power-up values                  and VERSION moves to 0x00010100.
     under software of release 1.0.
T5   A job stalls at stages 0 and 1 and          low      The retry sequencer counts stalled decodes   top_stall_counters,
     converges at stage 2. A counter taken                among the counted decodes, the record        sched_retry
     from a record flag adds 0 instead of 2,              carries the count and QSTALL adds it when
     and one fed from engine results counts               the record is written.
     a decode repeated after a fault twice.
==== ========================================== ======== ============================================ ==========================


4 First-pass review
===================

The first pass was added after release 1.1, and the plan's section on it was
reviewed the same way, by a reviewer who had no part in it and had the
requirements and the whole plan. Each case below is settled in the
specification.

==== ========================================== ======== ============================================ ==========================
Ref  Failing case                               Severity Fix                                          Covered by
==== ========================================== ======== ============================================ ==========================
F1   Engine 0 loads slot 3, engine 1 slot 9 and medium   The first-pass lane has the lowest bank      cwbuf_first_starved,
     the first pass slot 20 while strobe 4 of            priority and never holds the assembler or a  top_fp_mixed_throughput
     slot 12 merges, five accesses on four               min-sum lane back. Its load uses the cycles
     banks. A min-sum lane lost a grant, the             they leave and may take longer than 148
     assembler's ready dropped and the sense             cycles.
     port stalled.
F2   ENABLE cleared while the first pass        medium   The view is built only at the enable that    top_fp_tables
     decodes job J and set again 50 cycles               follows a code-table write, when no job is
     later rebuilt the column view under the             in the engine, which a checker asserts. Any
     decode, and J stopped on a false zero               other enable builds nothing.
     syndrome.
F3   A first-pass FSM upset flushed both banks  high     Recovery is per FSM. A decode fault drains   bf_upset_decode,
     but returned only the decoding job, so the          the pipeline and returns that job, the       bf_upset_load,
     loaded job was lost, and an unload cut              loaded job stays, and an unload completes or bf_upset_unload,
     short hung the output.                              restarts with the output told to drop what   bf_upset_walk, topupset_bf
                                                         it staged.
F4   A table of release 1.1 with a column in    low      A status bit reports the table unusable for  top_fp_weight5,
     five layers decodes in min-sum, but the             the first pass, and the event is logged only bf_unusable
     view check logged an error and raised irq           when a first-pass job is dispatched against
     on a system that sends only opcode 1.               it.
==== ========================================== ======== ============================================ ==========================


5 Neighbor-stage review
=======================

Neighbor-wordline correction was added after release 1.2, and the plan's
section on it was reviewed by a reviewer who had no part in it, with the
requirements, the plan and the specification's descriptor, read command,
sense, retry, history-cache and table-window rules. The sense path (reads in
any order, duplicates, late and stale neighbor packets, stages left or
restarted, abort, watchdog, malformed packets, parity reissue, stage F, the
histogram fold and commits under traffic) was traced and held. Each case
below is settled in the specification.

==== ========================================== ======== ============================================ ==========================
Ref  Failing case                               Severity Fix                                          Covered by
==== ========================================== ======== ============================================ ==========================
N1   With pages 3w, 3w + 1 and 3w + 2 on        high     The page delta is held per pair of victim    top_nbr_pages,
     wordline w, one delta per page type                 and neighbor page type in the banked         top_nbr_wear
     sent a second neighbor stage of another             NEIGHBOR window, with the neighbor read
     neighbor page type to a page of the                 offset beside it.
     wrong type.
N2   A victim on the last wordline of a closed  high     The descriptor's noagg bit means no          top_nbr_pages,
     block wrapped page + delta to an                    aggressor for any reason, and page + delta   sched_retry_neighbor
     unrelated wordline or named a page the              outside 0 to 4,095 is no aggressor (no
     channel never answers, so the job timed             read, fixed neighbor bit), never a wrap.
     out and quarantined its slot.
N3   The neighbor flag written with strobe      high     Flag and strobe code share one RETRY word,   regs_map,
     code 0 and the code raised to 3 by a                the write is refused with SLVERR on the      top_nbr_tables
     later write gave eight reads, so the bin            resulting entry, and the retry sequencer
     wrapped and a 3-bit read count wrapped              asserts at most three victim reads for a
     to 0.                                               neighbor stage.
N4   A page type whose plain stages use 0, 2,   medium   A stage can name any of the 16 LLR tables,   top_nbr_wear,
     4 and 6 strobes had no LLR table left               and an entry written as in release 1.2       sched_retry
     for a neighbor stage.                               selects the table it selected then.
N5   A descriptor with the new bit set was      low      The claim of compatibility covers            top_nbr_pages,
     illegal in release 1.2, and a forced                descriptors legal in release 1.2, and the    intake
     neighbor bit mapped an uncoupled                    neighbor bit used without an aggressor is
     wordline through entries set for                    programmable per page-type pair. The
     programmed aggressors.                              history-cache offset learned on such a
                                                         wordline is kept as for any success.
==== ========================================== ======== ============================================ ==========================


Cross-die rebuild was added after release 1.3, and the plan's section on it
was reviewed by a reviewer who had no part in it, with the requirements and
the whole plan. The last row was found while the specification was written
from the reviewed plan. Each case below is settled in the specification.

==== ========================================== ======== ============================================ ==========================
Ref  Failing case                               Severity Fix                                          Covered by
==== ========================================== ======== ============================================ ==========================
X1   CRC-32C is affine, so a map of two data    high     A map is used only with distinct (channel,   top_rb_maps
     entries and no parity entry rebuilt a               die) entries, exactly one parity entry,
     job on (0,0) from (1,0) alone, and the              the job's own entry as a data entry and at
     job ended REBUILT with another die's                least one other data entry, otherwise
     data and a matching CRC. A map that                 BAD_STRIPE. The specification states that
     omits two data members, or lists the                the CRC cannot catch a map wrong by an even
     parity member twice, did the same.                  number of members.
X2   A 16-member stripe with 16 stages took     medium   The bound is 2 x L x M member decodes        top_rb_faults,
     an accumulator parity error in member               besides the walk and the fault allowances,   top_rb_stops
     15's XOR pass. The restart passed the               and the record fields are sized to it. The
     decode bound of L + L x M, the watchdog             watchdog is armed again at a restart, and a
     armed once at the grant expired in the              fault or parity error after the final write
     rerun, and a parity error during the                has begun ends the job at once.
     final write restarted a job whose
     destination was already partly written.
X3   Queue 0 with three waiters beside one      medium   The bound counts one rebuild of each other   top_rb_grant,
     waiter in every other queue: the third              queue for each waiter granted before the     top_rb_stops
     waiter of queue 0 waited behind 64                  job in its own queue. REBUILD_WDOG has no
     rebuilds, not 31. With WATCHDOG off a               off value and resets to its largest value,
     member read that never returned kept the            so an owner always ends and frees the
     accumulator until reset.                            accumulator.
X4   A data member that miscorrected at its     low      Every member's CRC is checked, the parity    top_rb_outcomes
     start stage with a CRC mismatch was                 member's against its own CRC XOR the CRC of
     XORed in unchecked, and the job ended               4,220 zero bytes when the stripe has an
     REBUILD_CRC where the member's next                 even number of data members. A mismatch
     stage would likely have recovered it.               goes to the member's next stage.
X5   With every member checked, a member that   low      No fix is possible in the block. The         top_rb_outcomes,
     miscorrected to a word with a matching              specification states that such a job ends    top_rb_faults
     CRC leaves a matching CRC in the                    REBUILT with wrong data, and that
     accumulator too, because the CRC is                 REBUILD_CRC shows an accumulator fault that
     affine, so the final check that the plan            its parity missed. The test of a
     gave for that case can never fail on it.            miscorrected member expects REBUILT, and
                                                         REBUILD_CRC is shown by a double upset of
                                                         one accumulator row.
==== ========================================== ======== ============================================ ==========================

The test names in the last column are those of the make target test.
