==========================================
Lashio-LDPC Physical Design
==========================================

1 Flow
======

The block is built for ASAP7 with its RVT cells and the fakeram7 and
fakeregfile macros, on one clock of 425 MHz (2.353 ns). Four steps take the
RTL to routed and checked netlists.

============== ============ ===================================================================
Step           Make target  Result
============== ============ ===================================================================
Synthesis      make synth   whole block at the slow corner, slack by the tool's layout estimate
Layout         make pnr     each unit synthesized, placed, routed and timed at WC and BC
Equivalence    make pnr     each routed netlist proved equal to its RTL
Gate level     make gate    the block netlist under top_smoke, and its reset from unknown state
============== ============ ===================================================================

The tools behind each step and their versions are listed in tools/README.rst.
make pnr and make gate run outside CI.

1.1 Constraints
---------------

One SDC, syn/lsh_top.sdc, serves synthesis and every layout run. It holds
the clock, a clock uncertainty of 50 ps, and separate minimum and maximum
delays on every data port. The values are given below as shares of the
period.

============================ ======== ==========
Constraint                   Share    Value (ps)
============================ ======== ==========
clock period                 1.00     2,353
input delay, maximum         0.30     706
input delay, minimum         0.05     118
output delay, maximum        0.30     706
output delay, minimum        0.05     118
============================ ======== ==========

rst_n carries no input delay and is the one timing exception (a false path
from the port). It is asynchronous, and its release reaches the flops of the
block only through the two-flop synchronizer lsh_reset_sync. In a unit run
the port stands for that synchronizer output. Before placement it is an
unbuffered net with thousands of loads, so only data pins are timed, and
the recovery and removal of the reset tree are not timed by these runs.

1.2 Layout settings
-------------------

pnr/config.mk holds the settings of every layout run in the variables of
OpenROAD-flow-scripts. The unit's netlist and SDC replace the flow's own
synthesis. Every macro with a model in rtl/macros/macros_sim.f is given to
the flow through ADDITIONAL_LEFS and ADDITIONAL_LIBS, so a new macro kind
needs no edit. The main settings are listed below.

========================== =========================================
Variable                   Value
========================== =========================================
PLATFORM                   asap7
CORNERS                    WC BC
WC_LIB_FILES               SS cells and the macro Liberty files
BC_LIB_FILES               FF cells and the macro Liberty files
MACRO_PLACE_HALO           2 2
MACRO_PLACEMENT_TCL        pnr/macro_place.tcl
ADDITIONAL_LEFS            copies made by pnr/macro_lefs.py
GDS_ALLOW_EMPTY            fake.*
CORE_UTILIZATION           30
PLACE_DENSITY              0.55
NUM_CORES                  3
========================== =========================================

Two layout scripts handle the macros. The fakeregfile abstracts stop their
M4 obstruction 0.1 um inside the pin edge, while the pins end at 0.024 um,
and the router lands pin wires in that strip and breaks the M4 spacing
rules. pnr/macro_lefs.py therefore copies every macro LEF into the run
folder with the M4 obstruction closed up to the pin edge, as the fakeram7
abstracts have it, and the flow reads these copies. pnr/macro_place.tcl
then places the macros in rows of pairs, back to back at twice the halo,
so that every pin edge faces a channel of 12 um. The macro placer of the
flow finds them fixed and leaves them.

pnr/corner_report.tcl runs at the end of the flow on the extracted
parasitics and writes the setup and hold slack of each corner, the routing
state and the instance counts to 6_corners.rpt. pnr/check_reports.py reads
that report, the router's DRC report, the flow's exit status and the
equivalence result of each unit, and fails on any miss and on any file,
line or corner that is missing.

2 Synthesis of the block
========================

make synth reads the whole design, maps it to the slow-corner cells and
prints the figures below from the log and the netlist. The slack is the
synthesis tool's estimate of the layout (wires, clock tree and port
buffers), not a routed figure. The figures below come from one run of make
synth on the RTL of this release.

==================== =====================
Figure               Value
==================== =====================
run time             7 min on 3 threads
clock period         2,353 ps
worst slack          3 ps (met)
cells                939,767
flops                162,002
macros               624
macro area           327,428.90 um^2
==================== =====================

The netlist is flat, and only flops and macros keep the instance path of
their unit. Their split by unit is given below. Macro area is the LEF
footprint of each macro.

============ ======== ======= ============== ========================================
Unit         Flops    Macros  Area (um^2)    Macros by kind
============ ======== ======= ============== ========================================
regs         5,481    0       0.00
intake       1,063    8       2,889.22       8 fakeram7_128x64
sched        6,415    0       0.00
retry        14,734   2       6,773.96       2 fakeram7_2048x39
assembler    2,550    0       0.00
cwbuf        3,275    80      174,602.40     60 fakeram7_256x256, 20 fakeram7_256x32
engine 0     63,022   255     68,210.91      182 fakeregfile_128x64, 73 fakeregfile_64x64
engine 1     61,462   255     68,210.91      182 fakeregfile_128x64, 73 fakeregfile_64x64
output       3,998    24      6,741.50       24 fakeregfile_128x64
top          2        0       0.00
block        162,002  624     327,428.90
============ ======== ======= ============== ========================================

3 Layout
========

3.1 Sizes
---------

The block is far past what one layout run takes, so it is laid out unit by
unit from the same configuration and SDC. Every unit but the engine runs
whole at full size. The engine (about 370,000 cells) has no size parameter
of its own and runs as its parts. lsh_dec_ctrl, lsh_dec_tables and
lsh_dec_unload run whole. lsh_llrmap runs at 128 lanes, because at 256
lanes its 3,807 ports exceed the 3,744 pin places on the edge of its die.
lsh_dec_datapath runs at 16 lanes, which brings it under 40,000 cells. The
glue logic of lsh_engine itself is in none of these runs. The layout runs
below were made on the RTL before the engine's check records moved to a
deep record memory and before the last control-path recovery changes, and
have not been repeated on the RTL of this release. The synthesized cell
counts of the runs are given below.

================ ================= ========== ==============================
Run              Top module        Cells      Size
================ ================= ========== ==============================
intake           lsh_intake        10,345     whole
sched            lsh_sched         54,004     whole
retry            lsh_retry         70,453     whole
assembler        lsh_assembler     9,422      whole
cwbuf            lsh_cwbuf         83,811     whole
output           lsh_output        17,095     whole
regs             lsh_regs          21,751     whole
engine_ctrl      lsh_dec_ctrl      4,138      whole
engine_tables    lsh_dec_tables    6,697      whole
engine_llrmap    lsh_llrmap        22,082     whole (256 lanes), then LANES = 128
engine_unload    lsh_dec_unload    7,274      whole, 256 lanes
engine_datapath  lsh_dec_datapath  29,954     LANES = 16 of 256
================ ================= ========== ==============================

3.2 Results
-----------

The results of the last run of each unit are listed below, as
pnr/check_reports.py reads them from the reports of make pnr. Cells are the
placed instances without fill, tap and other physical-only cells. Slack is
in ps, on the parasitics extracted from the routed layout. DRC is the count
of the router's final DRC report, and Minutes is the time of the layout
flow alone. A unit passes when every net is routed, DRC is 0, no slack is
negative and equivalence ends with exit status 0.

=============== ====== ====== ========== ================== ================= ================== ================= === =========== ======= ======
Run             Cells  Macros Die (um^2) WC setup WNS / TNS WC hold WNS / TNS BC setup WNS / TNS BC hold WNS / TNS DRC Equivalence Minutes Result
=============== ====== ====== ========== ================== ================= ================== ================= === =========== ======= ======
intake          13,005 8      13,862     321.9 / 0.0        42.0 / 0.0        678.7 / 0.0        6.5 / 0.0         0   pass        9       pass  
assembler       16,706 0      4,920      687.2 / 0.0        16.3 / 0.0        793.4 / 0.0        2.7 / 0.0         0   pass        3       pass  
regs            33,541 0      11,746     879.0 / 0.0        55.8 / 0.0        1335.6 / 0.0       0.4 / 0.0         0   pass        4       pass  
output          38,109 24     31,112     810.8 / 0.0        93.7 / 0.0        1225.0 / 0.0       8.8 / 0.0         0   stopped     4       fail  
engine_ctrl     7,032  0      2,209      542.6 / 0.0        22.7 / 0.0        718.9 / 0.0        2.9 / 0.0         0   pass        6       pass  
engine_tables   15,946 19     21,640     407.4 / 0.0        28.9 / 0.0        668.2 / 0.0        -14.3 / -10568.1  0   pass        3       fail  
engine_unload   10,943 0      3,123      1113.7 / 0.0       33.1 / 0.0        1348.9 / 0.0       6.7 / 0.0         0   pass        2       pass  
engine_datapath 53,923 23     34,963     238.8 / 0.0        33.5 / 0.0        597.7 / 0.0        13.6 / 0.0        0   pass        5       pass  
=============== ====== ====== ========== ================== ================= ================== ================= === =========== ======= ======

3.3 Attempts
------------

A unit that failed was run a second time after a change of the common
configuration, and a unit that failed twice is recorded with its best run.
The changes and the runs they came from are listed below.

================ ======== ===========================================================
Run              Attempt  Outcome
================ ======== ===========================================================
engine_tables    1        1,553 DRC violations at the pin edges of the register files,
                          which the macro placer had packed a few microns apart
engine_tables    2        DRC 0 and equivalent, BC hold -14.3 ps with TNS -10,568 ps,
                          after hold repair in the clock tree step stopped at its buffer
                          limit (RSZ-0508)
output           1        3,460 DRC violations with the paired placement and the
                          abstracts as shipped
engine_llrmap    1        at 256 lanes, 3,807 ports for 3,744 pin places; the run
                          stopped at pin placement
output           2        layout passes, equivalence stopped by hand after 19 minutes
                          with no answer, so the run does not pass
engine_datapath  1        DRC 0 and equivalent, BC hold -2.1 ps with TNS -2.3 ps
engine_datapath  2        pass, with the second hold repair of pnr/hold_repair.tcl
================ ======== ===========================================================

The configuration grew over these runs in the order below. intake,
assembler, regs, engine_ctrl and engine_unload ran before the last three
changes. They have no register-file macro, and their hold slack was
positive without the margin, so the changes would not have applied to
them, but those runs were not repeated with the final configuration unless
the results table says so.

1. Paired macro placement with 12 um pin channels (pnr/macro_place.tcl).
2. Abstract copies with the M4 pin strip closed (pnr/macro_lefs.py).
3. A hold margin of 20 ps (HOLD_SLACK_MARGIN).
4. A second hold repair after the clock tree with a buffer limit of 60%
   (pnr/hold_repair.tcl).

The hold misses come from the 50 ps clock uncertainty of the SDC, which
also applies to hold. A flop whose enable feeds its own output back to its
input through one gate needs 10 to 30 ps of added delay at BC, and a unit
has thousands of them. No setup path of the RTL missed the clock in any
run.

4 Gate level
============

make gate runs the netlist of make synth, the whole block of 939,767 cells,
in the main simulator with the ASAP7 cell models and the macro models, and
without cell timing. Flops and macros start unknown. Two tests run, listed
below with their results.

============== ===================================================== ======== ===========
Test           Checks                                                Result   Run time
============== ===================================================== ======== ===========
top_smoke      the top-level smoke test of dv/top, on the netlist    pass     2 min
gate_reset     idle known inputs, 16 cycles of reset, then 200       pass     under 1 min
               cycles with every valid, ready and irq output known
============== ===================================================== ======== ===========

gate_reset watches s_axil_awready, s_axil_wready, s_axil_bvalid,
s_axil_arready, s_axil_rvalid, s_axis_desc_tready, m_axis_rcmd_tvalid,
s_axis_sense_tready, m_axi_awvalid, m_axi_wvalid, m_axi_bready and irq.
With rst_n held high from the start instead, the same test fails in every
one of its 200 cycles, so an unreset control flop is seen.

5 Not run
=========

The steps below were not run, or not in full.

* The whole block was not placed and routed, and the unit runs do not time
  the paths between units. Each unit sees 30% of the period on each port
  instead.
* The glue logic of lsh_engine and of lsh_top was in no layout run, and
  lsh_llrmap and lsh_dec_datapath ran at reduced lane counts.
* sched (54,004 cells), retry (70,453 cells) and cwbuf (83,811 cells) were
  synthesized but not placed and routed, and engine_llrmap was not run at
  128 lanes after its run at 256 lanes stopped. The layout runs took one
  at a time on three cores, and these did not fit the time.
* The equivalence of the routed output netlist was stopped after 19
  minutes without an answer. The synthesis stages were not used as hints
  for units with register-file macros, because the checker could not read
  the macro instances in them, and such proofs ran longer.
* engine_tables was left with its BC hold miss after two attempts, and was
  not run with the second hold repair that closed engine_datapath.
* intake, assembler, regs, engine_ctrl and engine_unload were not repeated
  with the final configuration (section 3.3).
* The recovery and removal of the reset tree were not timed (section 1.1).
* The gate-level tests ran on the synthesized netlist of the block, not on a
  routed one, without cell timing, and only top_smoke and gate_reset ran.
* Only the WC and BC corners were timed, and no IR drop, antenna or
  KLayout DRC and LVS check was counted.
