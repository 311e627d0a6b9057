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
the clock, a clock uncertainty of 50 ps for setup and 10 ps for hold, and
separate minimum and maximum delays on every data port. A hold check
launches and captures on the same edge, so jitter drops out of it, and after
the clock tree step the skew is timed on the propagated tree. The 10 ps
cover the error of that skew at the fast corner, about half a clock-buffer
delay there. The values are given below as shares of the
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
POST_DETAIL_ROUTE_TCL      tools/routed_repair.tcl (engine_datapath, engine)
========================== =========================================

The datapath met setup on the global-route estimate and missed it by
55 ps on the extracted routes, so its run repairs timing once more on the
extracted routes after detailed routing, routes the changes and checks the
route again, and its DRC figure is that of the repaired route.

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
buffers), not a routed figure. The figures below and the flop split by unit
come from one run of make synth on the RTL of this release.

==================== =====================
Figure               Value
==================== =====================
run time             7 min on 3 threads
clock period         2,353 ps
worst slack          8 ps (met)
cells                945,452
flops                163,621
macros               624
macro area           327,428.90 um^2
==================== =====================

The latest path runs inside the scheduler, from the registered refund of an
engine end to a deficit counter.

The netlist is flat, and only flops and macros keep the instance path of
their unit. Their split by unit is given below. Macro area is the LEF
footprint of each macro.

============ ======== ======= ============== ========================================
Unit         Flops    Macros  Area (um^2)    Macros by kind
============ ======== ======= ============== ========================================
regs         6,510    0       0.00
intake       1,063    8       2,889.22       8 fakeram7_128x64
sched        6,493    0       0.00
retry        14,899   2       6,773.96       2 fakeram7_2048x39
assembler    2,550    0       0.00
cwbuf        3,297    80      174,602.40     60 fakeram7_256x256, 20 fakeram7_256x32
engine 0     63,498   255     68,210.91      182 fakeregfile_128x64, 73 fakeregfile_64x64
engine 1     61,296   255     68,210.91      182 fakeregfile_128x64, 73 fakeregfile_64x64
output       4,013    24      6,741.50       24 fakeregfile_128x64
top          2        0       0.00
block        163,621  624     327,428.90
============ ======== ======= ============== ========================================

3 Layout
========

3.1 Sizes
---------

The block is far past what one layout run takes, so it is laid out unit by
unit from the same configuration and SDC. A unit under 40,000 synthesized
cells runs whole. lsh_sched and lsh_retry run at reduced sizes through the
size branches LSH_16_QUEUES (16 queues of 16 entries, 32 slots) and
LSH_8_SLOTS (32 queues, 8 slots) of lsh_pkg, which are used by no other
build. The engine (about 370,000 cells) runs as its parts, and whole with
LANES cut to 64. lsh_llrmap, lsh_dec_datapath and lsh_dec_update run
with fewer lanes. lsh_dec_records, which holds the 128 x 672 check-record
RAM, runs whole, and lsh_dec_update carries the Q FIFO. lsh_top runs whole
at reduced sizes through the size branch LSH_REDUCED_TOP (8 queues, 16
slots) with 16 lanes in each engine, so that the paths between units are
timed. The runs of engine_ctrl, engine_datapath, engine, cwbuf and top were
made on the RTL of this release, the others on that of release 1.0. Of
those units, the retry sequencer, the output and the register block have
changed since, to carry the count of stalled decodes, and the scheduler,
whose refund is now registered. The synthesized cell counts of the runs
are given below.

================ ================= =========== ========== ==================================
Run              Top module        Full size   Run size   Size of the run
================ ================= =========== ========== ==================================
intake           lsh_intake        10,345      10,345     whole
sched            lsh_sched         53,737      30,082     16 queues (LSH_16_QUEUES)
retry            lsh_retry         73,683      38,671     8 slots (LSH_8_SLOTS)
assembler        lsh_assembler     10,542      10,542     whole
cwbuf            lsh_cwbuf         26,917      26,917     whole
output           lsh_output        17,121      17,121     whole
regs             lsh_regs          21,751      21,751     whole
engine_ctrl      lsh_dec_ctrl      4,444       4,444      whole
engine_tables    lsh_dec_tables    6,697       6,697      whole
engine_llrmap    lsh_llrmap        n/a         11,943     LANES = 128 of 256
engine_unload    lsh_dec_unload    7,274       7,274      whole, 256 lanes
engine_datapath  lsh_dec_datapath  n/a         92,176     LANES = 64 of 256
engine_records   lsh_dec_records   20,334      20,334     whole
engine_update    lsh_dec_update    74,965      19,861     LANES = 64 of 256
engine           lsh_engine        371,603     107,748    LANES = 64 of 256
top              lsh_top           945,452     185,012    8 queues, 16 slots, LANES = 16
================ ================= =========== ========== ==================================

lsh_retry keeps about 33,000 cells at any slot count, most of them the valid
bits of the 4,096-entry history cache. The full size of lsh_dec_datapath was
not synthesized on its own, nor that of lsh_llrmap.

3.2 Results
-----------

The results of the last run of each unit are listed below, as
pnr/check_reports.py reads them from the reports of make pnr (each unit by
``make build/pnr/<run>/done``). Cells are the placed instances without
fill, tap and other physical-only cells. Slack is in ps, on the parasitics
extracted from the routed layout. DRC is the count of the router's final
DRC report, and Minutes is the time of the layout flow alone. A unit passes
when every net is routed, DRC is 0, no slack is negative and equivalence
ends with exit status 0.

=============== ======= ====== ========== ================== ================= ================== ================= === =========== ======= ======
Run             Cells   Macros Die (um^2) WC setup WNS / TNS WC hold WNS / TNS BC setup WNS / TNS BC hold WNS / TNS DRC Equivalence Minutes Result
=============== ======= ====== ========== ================== ================= ================== ================= === =========== ======= ======
intake          13,658  8      13,862     287.9 / 0.0        55.7 / 0.0        661.1 / 0.0        14.5 / 0.0        0   pass        2       pass
sched           43,484  0      12,915     172.8 / 0.0        41.7 / 0.0        642.3 / 0.0        16.5 / 0.0        0   pass        4       pass
retry           66,027  2      41,446     233.4 / 0.0        49.5 / 0.0        796.2 / 0.0        16.8 / 0.0        0   pass        5       pass
assembler       20,038  0      5,302      698.1 / 0.0        51.9 / 0.0        799.2 / 0.0        19.5 / 0.0        0   pass        3       pass
cwbuf           118,916 80     595,641    -189.0 / -5,167.1  57.7 / 0.0        462.4 / 0.0        14.9 / 0.0        0   pass        37      fail
output          36,905  24     31,118     862.1 / 0.0        61.2 / 0.0        1240.6 / 0.0       9.3 / 0.0         0   pass        3       pass
regs            37,258  0      11,746     789.4 / 0.0        84.0 / 0.0        1339.8 / 0.0       18.3 / 0.0        0   pass        3       pass
engine_ctrl     5,539   0      2,348      572.0 / 0.0        39.9 / 0.0        739.1 / 0.0        19.4 / 0.0        0   pass        2       pass
engine_tables   17,586  19     21,640     425.3 / 0.0        59.3 / 0.0        670.0 / 0.0        19.3 / 0.0        0   pass        2       pass
engine_llrmap   15,201  0      6,772      746.4 / 0.0        38.1 / 0.0        821.0 / 0.0        15.7 / 0.0        0   pass        2       pass
engine_unload   12,154  0      3,123      1089.3 / 0.0       52.1 / 0.0        1336.3 / 0.0       20.9 / 0.0        0   pass        2       pass
engine_datapath 139,799 60     92,878     17.0 / 0.0         48.2 / 0.0        481.7 / 0.0        18.0 / 0.0        0   pass        26      pass
engine_records  62,163  11     96,315     455.0 / 0.0        52.4 / 0.0        1020.5 / 0.0       15.0 / 0.0        0   pass        7       pass
engine_update   57,368  19     24,529     300.2 / 0.0        28.0 / 0.0        631.3 / 0.0        16.1 / 0.0        0   pass        4       pass
engine          162,926 79     118,029    35.7 / 0.0         44.2 / 0.0        525.5 / 0.0        17.7 / 0.0        0   pass        35      pass
top             259,236 150    548,939    138.5 / 0.0        38.2 / 0.0         821.8 / 0.0        16.0 / 0.0        0   no answer   21      fail
=============== ======= ====== ========== ================== ================= ================== ================= === =========== ======= ======

3.3 Attempts
------------

A unit that failed was run a second time after a change of the layout
settings, and a unit that failed twice is recorded with its best run. The
failed attempts on the RTL of this release are listed below. The other
units passed at their first run.

================ ======== ===========================================================
Run              Attempt  Outcome
================ ======== ===========================================================
engine_datapath  1        at LANES = 64, routed with DRC 0, hold met and equivalent,
                          WC setup -54.6 ps (TNS -229.1 ps) on the extracted routes,
                          from the input ctrl_dp_dec_bank to the delta flops with about
                          1,000 ps of hold buffers against a clock tree of 545 ps;
                          passed with the timing repair after the route
engine_datapath  1, 2     at LANES = 128 (168,047 cells), global routing 501,576
                          tracks over capacity at 30% utilization; the second run, at
                          20% and a density of 0.40, was stopped in global routing
engine           1, 2     lsh_engine whole at 256 lanes (371,603 cells, 49 ps spare in
                          synthesis): global routing 2,442,864 tracks over capacity
                          after 95 minutes at 30%; the second run, at 15% and a
                          density of 0.35, was stopped in global placement
engine_llrmap    1        2,783 ports for 2,752 pin places at 30% utilization,
                          stopped at pin placement; passed at 20%
engine_records   1        10,763 ports for 5,768 pin places, stopped at pin
                          placement; passed at 6%
engine_update    1        at LANES = 128, WC hold -389.8 ps on about 11,000 input
                          endpoints after the clock tree step, past the buffer limit
                          of the hold repair; passed at LANES = 64
output           1        layout clean, equivalence gave no answer in 10 minutes,
                          because the checker dropped every synthesis stage that
                          lacked the macro declaration; passed once the stages
                          carry it
cwbuf            1        with the 12 um pin channels, global routing stayed over
                          capacity (3.2 million tracks after 7 of 30 extra passes),
                          stopped after 38 minutes
cwbuf            2        with pin channels widened by pin count and rows spread over
                          the core, routed with DRC 0, hold met and equivalent, WC
                          setup -166.5 ps (TNS -8,868 ps)
cwbuf            3        RTL with the write parity formed from the registered row and
                          a two-entry queue on each engine lane, SDC with its own hold
                          uncertainty: routed with DRC 0, hold met and equivalent, WC
                          setup -69.8 ps (TNS -1,508.9 ps) on input paths through the
                          bank-address adders and the write-data enable, each with 40
                          to 55 hold buffers against a clock tree of 497 to 738 ps;
                          29,276 hold buffers; this is the best run
cwbuf            4        RTL with slot, row and write data registered ahead of the
                          adders: stopped in detailed routing after a clock tree of
                          651 to 1,004 ps; a rerun with the clock pin placed at the
                          middle of an edge gave a balanced tree (625 to 644 ps) but
                          stopped over capacity in global routing, and its read-parity
                          path missed by 845 ps after clock-tree repair
cwbuf            5        the present RTL, which also lets an engine read bypass its
                          empty queue, with the settings of run 3: routed with DRC 0,
                          hold met and equivalent, WC setup -189.0 ps (TNS -5,167.1
                          ps) from the engine request inputs into the queue entries
                          behind 17 hold buffers; 40,675 hold buffers in 118,916 cells
top              1        8 queues, 8 slots and 16 lanes (169,786 cells, 254 macros):
                          the buffer's 144 fakeram7_128x64 tiles in rows 4 um apart
                          left global routing over capacity (45,164 tracks after 30
                          extra passes), stopped after 38 minutes
top              2        8 queues, 16 slots and 16 lanes: routed with DRC 0, every
                          slack positive; equivalence exit 2 (no answer)
================ ======== ===========================================================

Runs 3 and 4 count as the two attempts on the RTL of this release. Run 5
measures the shipped RTL with unchanged settings and is the cwbuf row of
the results table. Its failing paths start at unit inputs, which arrive at
118 ps against a clock tree of about 500 ps in a unit run, and the block
layout of section 3.4 times the same logic behind flops of the other
units.

The layout settings that apply to every unit are the paired macro
placement with 12 um pin channels (pnr/macro_place.tcl), widened in
proportion to the pin count and spread over the core for macros with more
than 256 signal pins (only fakeram7_256x256, in cwbuf), the abstract
copies with the M4 pin strip closed (pnr/macro_lefs.py), a hold margin of
20 ps, and a second hold repair after the clock tree that may add up to
the instance count in buffers (pnr/hold_repair.tcl). Units whose ports
exceed the pin places of a 30% die get a lower utilization in
pnr/config.mk.

Every unit with macros builds a clock tree with 150 to 300 ps of skew,
because the macro clock pins are reached early and the flops late. Units
without macros show 2 to 4 ps. This is where the hold buffers go. With the
hold uncertainty cut from 50 to 10 ps, the decoder datapath at 16 lanes
needs 2,068 hold buffers where it needed about 17,600 (36,525 cells, WC
setup 338.1 ps, WC hold 51.2 ps, BC setup 679.6 ps, BC hold 16.3 ps, DRC 0,
equivalent).

In a unit run, inputs arrive at the minimum input delay of 118 ps against
a clock tree of up to 490 ps, which no block-level path would see, because
there the driving flops sit on the same tree.

The one setup miss, in cwbuf, comes from that hold repair. Its clock tree
reaches 500 to 850 ps over a 772 um die with 80 macros, so the repair pads
every input path by several hundred ps at BC. In release 1.0 the worst of
these paths went from assembler_cwbuf_wr through the row-parity XOR tree to
write_parity_s1. The parity is now formed from the registered row, and the
engine lanes' ready comes from their own queues, so that path and the
same-cycle path from the assembler's requests to cwbuf_engine_req_ready are
gone. The remaining misses run through the bank-address adders and the
write-data enable, which the present RTL also moves behind registers. In
the present RTL's run (5) the worst paths start at the engine request
inputs, which the hold repair pads with 17 buffers each, and 40,675 hold
buffers make up a third of its cells.

3.4 Whole block
---------------

lsh_top is also laid out whole from the same configuration and SDC, so
that the paths between units are timed. It runs with the size branch
LSH_REDUCED_TOP of lsh_pkg (8 queues of 16 entries and 16 slots) and
16 lanes in each engine, and synthesizes to 185,012 cells and 150 macros.
Fewer lanes save little, because most of an engine does not scale with the
lanes. At 8 slots the codeword buffer maps to 144 fakeram7_128x64 tiles,
and global routing over their rows stayed over capacity, so that run was
stopped. At 16 slots the block routed with DRC 0 in 21 minutes, and every
slack is positive (section 3.2). The clock tree spans 419 to 770 ps.

The paths between units were read from the routed layout with their worst
slack. They are listed below.

=============================================== ============ ==========
Path                                            Check        Slack (ps)
=============================================== ============ ==========
u_regs active bank to u_sched charge limits     WC setup     304.2
u_regs to u_retry                               WC setup     382.2
u_sched to u_retry                              WC setup     388.3
u_retry to u_assembler                          WC setup     586.1
u_assembler to u_cwbuf                          WC setup     723.3
u_sched dispatch to engine 1 loaded job         WC hold      54.4
engine 1 unload to u_output stage               BC hold      20.7
=============================================== ============ ==========

The routed netlist was not proved equivalent. The equivalence check ended
with exit 2 (no answer) after 21 minutes with 9,318 registers unpaired,
because the synthesis stages of this size are packed in a form that the
checker did not read, so its search ran unguided. A check in reset mode
ended with exit 1 at a data pin of an output-stage macro while rst_n was
low, with an incomplete witness and the same unpaired registers, and it is
not known whether that is a real difference. The run therefore counts as
failed, and top stays out of the default list of make pnr.

4 Gate level
============

make gate runs the netlist of make synth, the whole block of 945,452 cells,
in the main simulator with the ASAP7 cell models and the macro models, and
without cell timing. Flops and macros start unknown. Two tests run, listed
below with their results.

============== ===================================================== ======== ===========
Test           Checks                                                Result   Run time
============== ===================================================== ======== ===========
top_smoke      the top-level smoke test of dv/top, on the netlist    pass     3 min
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

* The whole block was laid out only at reduced sizes (section 3.4), and
  its routed netlist was not proved equivalent. The paths between units
  are timed only at those sizes.
* lsh_engine ran whole at 64 lanes, and lsh_llrmap, lsh_dec_datapath and
  lsh_dec_update at reduced lane counts. lsh_sched and lsh_retry ran at
  reduced queue and slot counts.
* cwbuf misses WC setup after two attempts on the RTL of this release, by
  69.8 ps in its best run and by 189.0 ps on its present RTL (section
  3.3).
* The recovery and removal of the reset tree were not timed (section 1.1).
* The gate-level tests ran on the synthesized netlist of the block, not on a
  routed one, without cell timing, and only top_smoke and gate_reset ran.
* Only the WC and BC corners were timed, and no IR drop, antenna or
  KLayout DRC and LVS check was counted.
