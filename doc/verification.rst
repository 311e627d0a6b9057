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
rtl/engine/lsh_dec_popcount.sv:32   1     2        guard for a partial last group, always true at
                                                   the engine's 256-lane width
=================================== ===== ======== ==================================================

2.4 Cover points
----------------

The cover points sit in bound modules, so the RTL carries none of them.
lsh_top_cover (dv/top) is bound into lsh_top in every top-level testbench,
and lsh_engine_cover (dv/coverage) into every lsh_engine, in the top-level
testbenches and in the engine testbench. Multi-valued points are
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
c_sense_for_aborted_job                  a sense packet for a slot whose job ended ABORTED
c_queue_disabled_reserved                QUEUE_ENABLE cleared for a queue that holds slots and a reservation
c_hcache_hit, c_hcache_miss              a history-cache lookup that hits, and one that misses
c_revoke_hit, c_revoke_miss              a revoke that takes the loaded job back, and one answered without it
c_watchdog_expiry                        a job's watchdog expires
c_ring_full, c_ring_wrap                 a record held by a full ring, and RING_PROD wrapping to 0
c_axi_bresp_slverr, c_axi_bresp_decerr   a write response of SLVERR and of DECERR
c_data_burst_error                       a DMA_ERROR event of the output
c_record_write_error                     a RING_WRITE_ERR event of the output
c_event_* (11 points)                    each event code (Interface Specification, 7.3), from any unit
c_upset_fsm_* (7 points)                 FSM_ILLEGAL from the intake, scheduler, retry sequencer,
                                         assembler, each engine and the output
c_upset_ptr_* (3 points)                 PTR_REPAIRED from the intake queues and the Q FIFO of each engine
======================================== ==============================================================

2.5 Results
-----------

The figures below come from one run of the Verilator half of the suite
(``make -j 4 test SIMS=verilator``, 63 Verilator tests, all passed, 1 hour
52 minutes on a shared machine) and ``make coverage`` on its data files,
which fails because cover points were missed.

=========================== ============ =================================
Quantity                    Target       Measured
=========================== ============ =================================
Line coverage               90%          3,488 of 3,525 lines, 99.0%
Branch coverage             90%          1,459 of 1,497 branches, 97.5%
Cover points hit            every point  54 of 81, 27 missed
=========================== ============ =================================

Every shipped file has at least 95% of its lines covered. The files with
the lowest figures are listed below with the behaviour that no test reaches.

================================ ============ ============= ===========================================
File                             Lines        Branches      Not reached
================================ ============ ============= ===========================================
lsh_output_records.sv            97/102       33/36         recovery of a held or issued record after an
                                                            illegal state of the record FSM
lsh_sched_wdrr.sv                128/133      59/63         a profile cap of 0 or above 32 (unwritten table)
lsh_dec_unload.sv                82/85        29/33         a second unload request while one is queued
lsh_intake_ring.sv               32/32        19/22         IRQ_COALESCE COUNT of 0, and 255 records pending
lsh_regs_counters.sv             29/30        13/14         one counter update arm
lsh_dec_cnu.sv, lsh_dec_update   143/147,     41/44,        saturation of an APP value at +-APP_MAX
                                 136/139      48/50
================================ ============ ============= ===========================================

The cover points missed are listed below. The four control-upset points
still missed (FSM_ILLEGAL of the intake, engine 1 and the output, and
PTR_REPAIRED of engine 1) wait for the control-upset tests of the top
level. The others have no top-level test yet.

====================================== ===================================================
Point                                  Missing stimulus
====================================== ===================================================
cg_top_full_table (all 16 bins)        no top-level test loads a retry table of 16 stages
cg_top_status.buf_parity               a second codeword-buffer parity error on one job
c_event_buf_parity                     a codeword-buffer parity error at the top level
c_event_ptr_fatal, c_event_read_lost   an irreconcilable pointer pair, and a read that
                                       never returns for 2^20 cycles
c_queue_disabled_reserved              QUEUE_ENABLE cleared while the queue holds slots
                                       and has a reservation
c_revoke_miss                          a revoke that finds the loaded job already started
c_axi_bresp_decerr                     a DECERR write response (the tests use SLVERR)
====================================== ===================================================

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

4 Control upsets
================

5 Decoding accuracy
===================

6 Mutants
=========
