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
delay there. The port delays are given below.

============================ ======== ==========
Constraint                   Share    Value (ps)
============================ ======== ==========
clock period                 1.00     2,353
input delay, maximum         0.30     706
input delay, minimum         0        0
output delay, maximum        0.30     706
output delay, minimum        0        0
============================ ======== ==========

The minimum delays are 0 so that the hold budgets of two units compose. An
input of one unit can be driven straight from a flop of its neighbour and
change one clock-to-Q after the edge, so a unit run assumes only that its
inputs do not change before the edge. An output minimum of 0 demands the
same of every output of the driving unit. A path from an input port to an
output port is held by the hold repair like any other.

The maximum delays do not compose in the same way. Each leaves 70% of the
period to its own unit, so a path between two units that used its whole
budget in both would take 1.4 periods. Such paths are timed only in the
run of the whole block (section 3.4).

In the chip the ports of a unit are driven and read by flops behind a clock
tree as deep as its own. A layout run therefore times its port delays from
the clock arrival at one of its own flops (set_input_delay and
set_output_delay with -reference_pin), the first register of the netlist
that is no macro. pnr/config.mk sets PORT_DELAY_REFERENCE for this, and
synthesis, which has no tree, times the ports from the ideal edge. Before
the clock tree is built the arrival at that flop is the ideal edge. After
it the arrival follows the built tree at each corner, so an input arrives
its minimum delay after the flops that capture it are clocked, less their
skew.

A virtual clock whose source latency was one figure of insertion delay was
tried first, on the whole block at reduced sizes with a latency of 600 ps
(its tree measured 736 ps at WC and about 350 to 385 ps at BC). The outputs
then missed BC hold by 48.3 ps, because the BC tree is about half as deep as
the WC tree and one figure serves only one corner. The latency of the
reference flop needs no figure and scales with each corner.

The clock tree step writes the clock arrival at the flops and macros of the
run (fewest, mean and most, WC) and report_clock_latency to
4_clock_tree.rpt (pnr/clock_tree_report.tcl). The insertion delays quoted
in section 3 come from that report.

rst_n carries no input delay and is the one timing exception (a false path
from the port). It is asynchronous, and its release reaches the flops of the
block only through the two-flop synchronizer lsh_reset_sync. In a unit run
the port stands for that synchronizer output. Before placement it is an
unbuffered net with thousands of loads, so only data pins are timed, and
the recovery and removal of the reset tree are not timed by the unit
runs. The run of the whole block times them (section 3.4).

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
POST_CTS_TCL               pnr/hold_repair.tcl
HOLD_SLACK_MARGIN          20
PORT_DELAY_REFERENCE       1 (read by syn/lsh_top.sdc)
========================== =========================================

No timing repair runs after the route. The datapath needed one while its
ports were timed from the ideal edge, because the long hold chains on its
inputs came out later on the extracted routes than on the global-route
estimate, and it missed setup by 55 ps. Under the port timing of section
1.1 the datapath reaches the extracted routes with 374.7 ps of WC setup
slack, and the script of that repair (tools/routed_repair.tcl) is kept
outside the build.

Two layout scripts handle the macros. The fakeregfile abstracts stop their
M4 obstruction 0.1 um inside the pin edge, while the pins end at 0.024 um,
and the router lands pin wires in that strip and breaks the M4 spacing
rules. pnr/macro_lefs.py therefore copies every macro LEF into the run
folder with the M4 obstruction closed up to the pin edge, as the fakeram7
abstracts have it, and the flow reads these copies. pnr/macro_place.tcl
then places the macros in rows of pairs, back to back at twice the halo,
so that every pin edge faces a channel of 12 um. The macro placer of the
flow finds them fixed and leaves them. Where every macro of a run sits in a
numbered bank (g_bank[N] in its instance name, as in lsh_cwbuf), each bank
is placed in a region of its own, one cell of a grid over the core. The
tiles of a bank share their read multiplexers and the bank's parity check,
and spread over the whole core these paths missed setup by far.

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
buffers), not a routed figure.

The last run took the RTL of 0a4e98b, in which the sense epoch is 14 bits
wide, the read-command tag leaves on its own output (m_axis_rcmd_tid), and
both arbiters of the scheduler have new deficit rules for draining
queues. It met with 19 ps.
Its figures are given below beside those of earlier runs of this release.
The runs of fd93b00 and d72195c missed the clock in the first-pass arbiter,
which found the largest of the 32 queue credits of 24 bits in one cycle by
a chain of compares. From 193ee52 on, the first-pass arbiter takes the
largest credit from the min-sum arbiter, which registers the largest weight
times QUANTUM. lsh_sched alone on 193ee52 (make synth SYNTH_TOP=lsh_sched
SYNTH_F=pnr/sched.f, 32 queues) met with 11 ps, 97,293 cells and 11,783
flops. Note that once the clock is missed the synthesis tool aims at the
slack it can reach, so the cell counts of the runs that missed are not
comparable with a run that met.

==================== ================= ================= ================= ================= ================= =================
Figure               0a4e98b           f1ba1fb           193ee52           fd93b00           d72195c           Release 1.3
==================== ================= ================= ================= ================= ================= =================
clock period         2,353 ps          2,353 ps          2,353 ps          2,353 ps          2,353 ps          2,353 ps
worst slack          19 ps (met)       49 ps (met)       44 ps (met)       -651 ps (missed)  -675 ps (missed)  24 ps (met)
cells                1,212,150         1,216,361         1,216,622         1,218,377         1,208,583         1,137,222
flops                202,749           201,967           201,999           202,026           201,158           193,677
macros               681               681               681               681               681               671
macro area           343,440 um^2      343,440 um^2      343,440 um^2      343,440 um^2      343,440 um^2      340,631 um^2
==================== ================= ================= ================= ================= ================= =================

In the run of 0a4e98b, as on release 1.3, the latest path runs in the
deficit arithmetic of the scheduler, from the refund queue register of the
engine WDRR (u_sched.u_engines.u_wdrr.refund_queue_q) to a deficit register
(queue 27, queue 0 on release 1.3). The release 1.2 RTL met with 44 ps
(1,125,064 cells, 191,041 flops), on a run made before the buffer's
first-pass lane was cut to the hard read.

The netlist is flat, and only flops and macros keep the instance path of
their unit. Their split by unit in the run of 0a4e98b is given below.
Macro area is the LEF footprint of each macro.

============ ======== ======= ============== ========================================
Unit         Flops    Macros  Area (um^2)    Macros by kind
============ ======== ======= ============== ========================================
regs         9,638    0       0.00
intake       1,063    8       2,889.22       8 fakeram7_128x64
sched        11,416   0       0.00
retry        20,244   2       6,773.96       2 fakeram7_2048x39
assembler    3,420    0       0.00
cwbuf        3,645    80      174,602.40     60 fakeram7_256x256, 20 fakeram7_256x32
engine 0     62,694   255     68,210.91      182 fakeregfile_128x64, 73 fakeregfile_64x64
engine 1     63,042   255     68,210.91      182 fakeregfile_128x64, 73 fakeregfile_64x64
first pass   20,687   35      9,831.36       35 fakeregfile_128x64
output       6,898    46      12,921.22      46 fakeregfile_128x64
top          2        0       0.00
block        202,749  681     343,440
============ ======== ======= ============== ========================================

2.1 Constant register bits
--------------------------

Synthesis of release 1.1 turned 582 register bits into constants. Most were fields that the RTL held in flops although they never
change: the reserved bits of the completion record in the output writer,
the unit field of every registered event, the reserved fields of the read
command and the descriptor in the retry sequencer, and one error bit of the
AXI4-Lite responses. These registers now hold only their live fields, and
the constant fields are added where the value leaves the flop. The popcount
flops of the decoder, one of which the tool took to power up at its constant
value, now have a reset.

The whole block of release 1.2, synthesized after these changes, had 33
constant register bits by the tool's count (582 in release 1.1). Most are
event code and slot bits that are constant only because of how the block
uses each source, and the charge registers of the scheduler below. Two were
the top bits of the first-pass flip limit in lsh_bf_datapath (limit2_q and
limit3_q), whose sum was formed one bit wider than the limit can be. Release
1.3 holds the limit in three bits, and its run of section 2 counts 32
constant bits (31 in the run of 0a4e98b). In each run the tool took one bit
that no reset sets to power up at its constant value. The bits of the release 1.3 run were not
listed by name. Unit synthesis of the units changed in release 1.2 counted
the constant bits below.

============== ======== ======= ===============================================
Unit           Before   After   Bits that remain and why
============== ======== ======= ===============================================
lsh_output     270      2       one code bit of its event, zero in every code it
                                sends; the writer's illegal-state event flag,
                                kept for recovery
lsh_retry      72       2       one code bit of its event; one strobe-code bit
                                that the retry proof reads by name
lsh_regs       51       9       the log's own event source, always slot 0 and
                                FSM_ILLEGAL
lsh_intake     8        3       two event code bits, as the intake's codes fit
                                in two bits; the top status bit of a reject,
                                never set by the intake
lsh_assembler  5        1       one event code bit
lsh_dec_ctrl   6        2       two event code bits
============== ======== ======= ===============================================

The event code keeps its shared four-bit format in every unit, because a
code per unit would obscure the event port. The scheduler's event is now a
constant beside its valid flop, and the buffer holds only the slot and code
of its events. The scheduler's charge registers still hold cycle counts
whose low seven bits are always zero (every charge is a multiple of 128
cycles), and the diagonal of its revoke order matrix is always zero. These
were left, because holding the charges in units of 128 cycles would change
the arithmetic that the deficit proofs and checkers read.

2.2 Margin against a tighter clock
----------------------------------

Synthesis aims at the clock and gives back area on the paths that meet it,
so the slack of a run stays small at any clock it can meet (37 ps at
2,353 ps and 27 ps at 1,853 ps below) and is not a margin. The margin of
lsh_retry at full size was therefore found by synthesizing it alone against
shorter clocks, with the port delays held in ps. The last two rows move the
inputs 268 ps later and the outputs 268 ps earlier, the depth of the
estimated clock tree, because a layout run times its ports from a flop
behind its own tree and synthesis times them from the ideal edge. The RTL
is that of release 1.3 with the rebuild fields added to the package, on
which the whole block met with 1 ps (1,137,024 cells, 193,677 flops). The
runs are listed below.

========== ========== =========== ========== ==========================================
Clock (ps) Input (ps) Output (ps) Slack (ps) Latest path
========== ========== =========== ========== ==========================================
2,353      706        706         37         sched_retry_admit to the slot state
1,853      706        706         27         sched_retry_admit_valid to the slot state
1,753      706        706         -42        clear pick to retry_assembler_expect, the
                                             admission path at -4
2,053      974        438         32         sched_retry_admit to the slot state
1,853      974        438         3          clear pick to retry_assembler_expect, the
                                             admission path at 4
========== ========== =========== ========== ==========================================

The admission path from sched_retry_admit through the slot's next state
therefore has at least 500 ps of margin at 2,353 ps on either timing of the
ports. It is the latest path of most runs because the admission is applied
first and every later event of the slot's cycle is decided on its result.

The release with the cross-die rebuild adds the rebuild steps to every slot
of lsh_retry (about 116,000 cells at full size) and the rebuild pass to
lsh_output. Both units were measured again at full size in the same way,
with make synth for the 2,353 ps rows and copies of syn/lsh_top.sdc for the
others. The lsh_retry rows marked changed were run after the two changes
described below, and every other row on the RTL as first built. The runs
are listed below.

========== ======== ========== ========== =========== ========== =====================================
Unit       RTL      Clock (ps) Input (ps) Output (ps) Slack (ps) Latest path
========== ======== ========== ========== =========== ========== =====================================
lsh_retry  as built 2,353      706        706         14         sched_retry_admit to the slot state
lsh_retry  as built 2,053      706        706         22         sched_retry_admit to the slot state
lsh_retry  as built 1,853      706        706         1          sched_retry_admit to the slot state
lsh_retry  as built 2,253      974        438         12         sched_retry_admit to the slot state
lsh_retry  as built 2,053      974        438         -41        sched_retry_admit to the slot state,
                                                                 and REBUILD_WDOG to the rebuild
                                                                 deadline at -41
lsh_retry  changed  2,353      706        706         31         rebuild owner's slot to the slot state
lsh_retry  changed  2,053      706        706         39         engine_retry_result_valid to the slot
                                                                 state
lsh_retry  changed  1,853      706        706         -14        engine_retry_result_valid to
                                                                 retry_bf_result_ready, through the
                                                                 unit, the slot paths at 5
lsh_retry  changed  2,053      974        438         7          engine_retry_result_valid to the slot
                                                                 state
lsh_output as built 2,353      706        706         10         fill pointer of output stage 1 to its
                                                                 buffer state
lsh_output as built 2,053      706        706         37         writer's beats left to its address
lsh_output as built 1,853      706        706         3          rebuild pass state to
                                                                 output_retry_rb_ready
lsh_output as built 2,053      974        438         18         rebuild pass source to the writer's
                                                                 address
lsh_output as built 1,853      974        438         3          m_axi_awready to the writer's
                                                                 accumulator error flag
========== ======== ========== ========== =========== ========== =====================================

lsh_output meets 1,853 ps on either timing of the ports, so its margin is
at least 500 ps, and it was not changed. lsh_retry as first built missed
2,053 ps with the ports moved by the tree, so its margin on that timing
was less than 300 ps. Two paths failed there. The admission's slot compare
came first in the slot's cycle, and every later event was decided on the
admitted state. The port REBUILD_WDOG fed the adder that forms the rebuild
deadline.

Two changes restore the margin. lsh_retry_slot works out the later events
twice, for the slot as it was and as admitted, and the admission's slot
compare picks one of the two at the end. Its function is unchanged, and
the equivalence checker proved the new lsh_retry_slot equal to the old at
slots 0 and 21. REBUILD_WDOG is registered before the deadline adder, so a
write to it reaches the deadline one cycle later. The changed unit meets
2,053 ps on either timing of the ports, with 119,266 cells and 19,704
flops at 2,353 ps (116,337 and 19,672 as first built). At 1,853 ps it
misses by 14 ps on the path from engine_retry_result_valid to
retry_bf_result_ready, which passes through the unit from port to port
and met by 29 ps as first built. Its budget is the same on either timing
of the ports, and by the 1,853 ps run its margin at 2,353 ps is about
480 ps. make synth of the whole block on the changed RTL met with 73 ps
(1,199,742 cells, 200,245 flops, 681 macros of 343,440 um^2), its latest
path running from the rebuild owner's slot register to a slot state of
lsh_retry.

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
timed.

Every run took the RTL of 0a4e98b with the port timing of section 1.1.
The synthesized cell counts of the runs are given below, each from the
synthesis of its own run. The full sizes of the units that run reduced come
from earlier runs of make synth on that unit alone.

================ ================= =========== ========== ==================================
Run              Top module        Full size   Run size   Size of the run
================ ================= =========== ========== ==================================
intake           lsh_intake        10,353      10,353     whole
sched            lsh_sched         97,293      52,457     16 queues (LSH_16_QUEUES)
retry            lsh_retry         119,266     62,334     8 slots (LSH_8_SLOTS)
assembler        lsh_assembler     16,649      16,649     whole
cwbuf            lsh_cwbuf         27,178      27,178     whole
output           lsh_output        31,870      31,870     whole
regs             lsh_regs          36,536      36,536     whole
engine_ctrl      lsh_dec_ctrl      4,423       4,423      whole
engine_tables    lsh_dec_tables    7,200       7,200      whole
engine_llrmap    lsh_llrmap        n/a         11,952     LANES = 128 of 256
engine_unload    lsh_dec_unload    7,223       7,223      whole, 256 lanes
engine_datapath  lsh_dec_datapath  n/a         92,197     LANES = 64 of 256
engine_records   lsh_dec_records   20,334      20,334     whole
engine_update    lsh_dec_update    74,965      38,428     LANES = 128 of 256
engine           lsh_engine        371,603     107,452    LANES = 64 of 256
bf               lsh_bf            129,805     129,805    whole
top              lsh_top           945,452     380,919    8 queues, 16 slots, LANES = 16
================ ================= =========== ========== ==================================

lsh_retry keeps about 33,000 cells at any slot count, most of them the valid
bits of the 4,096-entry history cache. Both reduced runs pass the 40,000
cells of a unit run, lsh_retry with 62,334 cells at 8 slots and lsh_sched,
split into its engine and list parts, with 52,457 at 16 queues, and each
lays out in under 3 minutes. The full sizes of both were synthesized alone
on release 1.3 with make synth SYNTH_TOP=lsh_sched and SYNTH_TOP=lsh_retry,
which met with 12 ps and 0 ps to spare, and lsh_retry met with 37 ps on the
RTL of section 2.2, where its margin is given. lsh_sched on 193ee52 takes
97,293 cells at full size and meets the clock (section 2). With the
cross-die rebuild of release 1.4, lsh_retry takes 119,266 cells at full
size (section 2.2). Neither was synthesized alone at full size on
0a4e98b. The full size of lsh_dec_datapath was not synthesized on its own,
nor that of lsh_llrmap.

3.2 Results
-----------

The results of the last run of each unit are listed below, as
pnr/check_reports.py reads them from the reports of make pnr (each unit by
``make build/pnr/<run>/done``). Cells are the placed instances without
fill, tap and other physical-only cells. Slack is in ps, on the parasitics
extracted from the routed layout. DRC is the count of the router's final
DRC report, and Minutes is the time of the layout flow alone. RTL gives the
commit whose RTL the run took, and Ports the minimum port delays of the
run in ps, timed as section 1.1 gives. A unit passes when every net is
routed, DRC is 0, no slack is negative and equivalence ends with exit
status 0.

=============== ======= ===== ======= ====== ========== ================== ================= ================== ================= === =========== ======= ======
Run             RTL     Ports Cells   Macros Die (um^2) WC setup WNS / TNS WC hold WNS / TNS BC setup WNS / TNS BC hold WNS / TNS DRC Equivalence Minutes Result
=============== ======= ===== ======= ====== ========== ================== ================= ================== ================= === =========== ======= ======
intake          0a4e98b 0     11,302  8      13,858     461.2 / 0.0        57.2 / 0.0        686.5 / 0.0        16.3 / 0.0        0   pass        1.2     pass
sched           0a4e98b 0     58,823  0      22,778     124.1 / 0.0        42.3 / 0.0        598.8 / 0.0        16.5 / 0.0        0   pass        2.3     pass
retry           0a4e98b 0     70,233  2      51,270     228.8 / 0.0        47.4 / 0.0        650.5 / 0.0        19.7 / 0.0        0   pass        2.6     pass
assembler       0a4e98b 0     20,374  0      7,827      641.1 / 0.0        52.8 / 0.0        768.5 / 0.0        17.3 / 0.0        0   pass        1.4     pass
cwbuf           0a4e98b 0     77,238  80     596,182    357.9 / 0.0        40.3 / 0.0        634.6 / 0.0        16.2 / 0.0        0   pass        7.4     pass
output          0a4e98b 0     43,377  46     58,872     747.6 / 0.0        24.8 / 0.0        819.9 / 0.0        11.3 / 0.0        0   pass        4.4     pass
regs            0a4e98b 0     43,523  0      20,214     916.8 / 0.0        46.2 / 0.0        1327.4 / 0.0       16.2 / 0.0        0   pass        2.4     pass
engine_ctrl     0a4e98b 0     6,121   0      2,352      456.3 / 0.0        56.0 / 0.0        682.2 / 0.0        19.5 / 0.0        0   pass        1.0     pass
engine_tables   0a4e98b 0     10,250  19     21,924     418.6 / 0.0        59.9 / 0.0        668.6 / 0.0        22.8 / 0.0        0   pass        1.1     pass
engine_llrmap   0a4e98b 0     13,798  0      6,946      661.6 / 0.0        48.6 / 0.0        781.1 / 0.0        20.7 / 0.0        0   pass        1.0     pass
engine_unload   0a4e98b 0     8,644   0      3,130      1162.3 / 0.0       58.1 / 0.0        1389.8 / 0.0       16.3 / 0.0        0   pass        0.9     pass
engine_datapath 0a4e98b 0     114,364 60     92,878     374.7 / 0.0        29.8 / 0.0        736.9 / 0.0        10.9 / 0.0        0   pass        4.8     pass
engine_records  0a4e98b 0     38,251  11     96,315     571.6 / 0.0        35.0 / 0.0        990.9 / 0.0        16.3 / 0.0        0   pass        2.2     pass
engine_update   0a4e98b 0     59,539  37     47,293     512.6 / 0.0        15.9 / 0.0        698.9 / 0.0        8.8 / 0.0         0   pass        2.2     pass
engine          0a4e98b 0     131,901 79     118,042    548.7 / 0.0        44.7 / 0.0        723.1 / 0.0        14.5 / 0.0        0   pass        8.3     pass
bf              0a4e98b 0     146,418 35     85,780     632.6 / 0.0        38.1 / 0.0        768.3 / 0.0        17.5 / 0.0        0   pass        5.2     pass
top             0a4e98b 0     467,959 207    682,737    203.4 / 0.0        6.6 / 0.0         963.3 / 0.0        4.3 / 0.0         0   not ended   13.1    open
=============== ======= ===== ======= ====== ========== ================== ================= ================== ================= === =========== ======= ======

Every unit run took the RTL of 0a4e98b with the port timing of section
1.1. The runs of sched, retry and assembler, whose RTL had changed, gave new
figures, and every other unit gave the same figures as on the RTL it was
last laid out on. The machine was shared with other runs, so the minutes
are longer than on an idle machine. The run of top routed and met timing,
and its equivalence had not ended after an hour (section 3.4).

3.3 Attempts
------------

A unit that failed was run a second time after a change of the layout
settings, and a unit that failed twice is recorded with its best run.
Under the port timing of section 1.1 every unit run of section 3.2 passed
at its first attempt. engine_datapath and engine were laid out once more
after the timing repair after the route was left out (section 1.2), and
gave the same figures. The block routed and met timing, and no
equivalence check of it has ended (section 3.4).

The failed attempts are listed below. Ports gives the timing of each
attempt: edge where every port was timed from the ideal clock edge with
minimum delays of 118 ps, virtual for a virtual port clock of 600 ps
latency, 118 for minimum delays of 118 ps from a flop of the run, and 0
for the port timing of section 1.1.

================ ======== ======== =======================================================
Run              Attempt  Ports    Outcome
================ ======== ======== =======================================================
engine_datapath  1        edge     at LANES = 64, routed with DRC 0, hold met and
                                   equivalent, WC setup -54.6 ps (TNS -229.1 ps) on the
                                   extracted routes, from the input ctrl_dp_dec_bank to
                                   the delta flops with about 1,000 ps of hold buffers
                                   against a clock tree of 545 ps; passed with the timing
                                   repair after the route
engine_datapath  1, 2     edge     at LANES = 128 (168,047 cells), global routing 501,576
                                   tracks over capacity at 30% utilization; the second
                                   run, at 20% and a density of 0.40, was stopped in
                                   global routing
engine           1, 2     edge     lsh_engine whole at 256 lanes (371,603 cells, 49 ps
                                   spare in synthesis): global routing 2,442,864 tracks
                                   over capacity after 95 minutes at 30%; the second run,
                                   at 15% and a density of 0.35, was stopped in global
                                   placement
engine_llrmap    1        edge     2,783 ports for 2,752 pin places at 30% utilization,
                                   stopped at pin placement; passed at 20%
engine_records   1        edge     10,763 ports for 5,768 pin places, stopped at pin
                                   placement; passed at 6%
engine_update    1        edge     at LANES = 128, WC hold -389.8 ps on about 11,000 input
                                   endpoints after the clock tree step, past the buffer
                                   limit of the hold repair; passed at LANES = 64
engine_update    2        118      at LANES = 128: passed, 2,145 hold buffers against a
                                   tree of 463 to 472 ps at the flops and 232 to 420 ps at
                                   the macros (WC)
output           1        edge     layout clean, equivalence gave no answer in 10 minutes,
                                   because the checker dropped every synthesis stage that
                                   lacked the macro declaration; passed once the stages
                                   carry it
cwbuf            1        edge     with the 12 um pin channels, global routing stayed over
                                   capacity (3.2 million tracks after 7 of 30 extra
                                   passes), stopped after 38 minutes
cwbuf            2        edge     with pin channels widened by pin count and rows spread
                                   over the core, routed with DRC 0, hold met and
                                   equivalent, WC setup -166.5 ps (TNS -8,868 ps)
cwbuf            3        edge     RTL with the write parity formed from the registered
                                   row and a two-entry queue on each engine lane, SDC with
                                   its own hold uncertainty: routed with DRC 0, hold met
                                   and equivalent, WC setup -69.8 ps (TNS -1,508.9 ps) on
                                   input paths through the bank-address adders and the
                                   write-data enable, each with 40 to 55 hold buffers
                                   against a clock tree of 497 to 738 ps; 29,276 hold
                                   buffers
cwbuf            4        edge     RTL with slot, row and write data registered ahead of
                                   the adders: stopped in detailed routing after a clock
                                   tree of 651 to 1,004 ps; a rerun with the clock pin
                                   placed at the middle of an edge gave a balanced tree
                                   (625 to 644 ps) but stopped over capacity in global
                                   routing, and its read-parity path missed by 845 ps
                                   after clock-tree repair
cwbuf            5        edge     the release 1.1 RTL, which also lets an engine read
                                   bypass its empty queue, with the settings of run 3:
                                   routed with DRC 0, hold met and equivalent, WC setup
                                   -189.0 ps (TNS -5,167.1 ps) from the engine request
                                   inputs into the queue entries behind 17 hold buffers;
                                   40,675 hold buffers in 118,916 cells
top              1        edge     8 queues, 8 slots and 16 lanes (169,786 cells, 254
                                   macros): the buffer's 144 fakeram7_128x64 tiles in rows
                                   4 um apart left global routing over capacity (45,164
                                   tracks after 30 extra passes), stopped after 38 minutes
cwbuf            6        118      the buffer's next revision (read parity checked per
                                   bank ahead of the port multiplexer, a first-pass read
                                   lane, 27,486 cells and 4,157 flops): global routing
                                   ended over capacity beside the data-RAM tiles of banks
                                   0 and 3 (5,349 nets across an edge of 4,608 tracks), so
                                   the flow stopped; the clock tree step had added 6 hold
                                   buffers against a tree of 834 to 857 ps at the flops
cwbuf            7        118      the release 1.1 RTL: routed with DRC 0, every slack
                                   positive and equivalent, WC setup 77.6 ps spare on the
                                   read path from a data-RAM row register to port_rsp_s3;
                                   90 hold buffers in 77,662 cells against a tree of 807
                                   to 834 ps at the flops
cwbuf            8        118      the release 1.2 RTL, whose first-pass lane returns the
                                   hard read of a row (27,178 cells, 3,645 flops), with
                                   the settings of run 7: WC setup -168.2 ps after the
                                   clock tree on the parity check of bank 0 (read-row
                                   register to port_parity_error_s3), as the tiles of each
                                   bank lay in all five macro rows; stopped in global
                                   routing at 2,603 tracks over capacity after 23 of 30
                                   extra passes, to leave time for run 9
cwbuf            9        118      the release 1.2 RTL with each bank in a region of its
                                   own: routed with DRC 0, every slack positive and
                                   equivalent, WC setup 396.9 ps spare from
                                   assembler_cwbuf_wr to the output
                                   cwbuf_assembler_req_ready; 116 hold buffers in 76,754
                                   cells against a tree of 790 to 818 ps at the flops
top              2        edge     8 queues, 16 slots and 16 lanes on the release 1.2 RTL:
                                   routed with DRC 0, every slack positive; equivalence
                                   exit 2 (no answer)
top              3        virtual  same size and RTL, with a virtual port clock of 600 ps
                                   latency: routed with DRC 0, BC hold -48.3 ps at output
                                   ports; equivalence read no stage and was stopped
                                   (section 3.4)
top              4        118      same size and RTL: routed with DRC 0 and every slack
                                   positive; its equivalence check did not end
top              5        118      RTL of eafca08: routed with DRC 0, WC setup 196.2 ps
                                   and BC hold 10.1 ps spare; the open-tool equivalence
                                   did not end within its hour
top              6        0        RTL of 6e5f190: routed with DRC 0 and every slack
                                   positive (section 3.4); the open-tool equivalence was
                                   stopped while the model of the RTL was being built
================ ======== ======== =======================================================

Runs 3 and 4 of cwbuf were the two attempts on RTL changed for timing,
with the ports timed from the ideal clock edge. Run 7 laid out the release 1.1 RTL with the ports timed
from a flop of the run and passed. Run 6 laid out the buffer with its
first-pass lane, whose 768-bit response added a fourth row multiplexer,
and global routing failed. The lane now takes the hard read of each bin
(1 where the bin is not zero), formed at every bank beside its parity
check, so its multiplexer and response register are 256 bits wide. Runs 8
and 9 were the two attempts on that RTL. Run 8 kept the macro placement,
and each bank's parity check gathered its row from across the core. Run 9
placed each bank in one quarter of the core and passed, and every later
run of cwbuf keeps that placement.

The layout settings that apply to every unit are the paired macro
placement with 12 um pin channels (pnr/macro_place.tcl), widened in
proportion to the pin count and spread over the core for macros with more
than 256 signal pins (only fakeram7_256x256, in cwbuf, with each bank in a
region of its own), the abstract copies with the M4 pin strip closed
(pnr/macro_lefs.py), a hold margin of 20 ps, and a second hold repair
after the clock tree that may add up to the instance count in buffers
(pnr/hold_repair.tcl). Units whose ports exceed the pin places of a 30%
die get a lower utilization in pnr/config.mk.

With the hold uncertainty cut from 50 to 10 ps, the decoder datapath at
16 lanes with the ports timed from the ideal edge needed 2,068 hold
buffers where it had needed about 17,600 (36,525 cells, WC setup 338.1 ps,
WC hold 51.2 ps, BC setup 679.6 ps, BC hold 16.3 ps, DRC 0, equivalent).

With the ports timed from the ideal edge, an input of a unit run arrived
at its minimum delay of 118 ps while the flops behind it were clocked 300
to 750 ps later by the tree of the run, which no path of the block sees.
The hold repair padded every input path to cover that gap, and in cwbuf
these chains were what missed setup. Run 5 of cwbuf needed 40,675 hold
buffers, a third of its cells, and its worst paths ran from the engine
request inputs through 17 hold buffers each. With the port delays taken
from a flop of the run (run 7), the clock tree step added 24 hold
buffers, the repair after global routing 66 more, and the worst WC path
lies between registers.

The minimum delays of 0 leave every path from an input port to a flop,
and every path from a flop to an output port, to be held by the layout
alone. The hold repair coped in every run, and every run kept a positive
setup slack. The hold buffers of the runs of section 3.2 are
listed below, beside those of the last run of the same unit with minimum
delays of 118 ps from a flop of the run where one was recorded (release
1.3, and for cwbuf run 9 on release 1.2 and for engine_update the run at
128 lanes). The clock arrival at the flops is that of 4_clock_tree.rpt
(WC), fewest to most.

=============== ========= ========= ===============
Run             Hold bufs At 118 ps Flop clock (ps)
=============== ========= ========= ===============
intake          376       311       206 to 213
sched           1,320     4         213 to 220
retry           1,345     15        278 to 287
assembler       421       50        155 to 161
cwbuf           1,875     116       856 to 871
output          2,515     79        294 to 303
regs            377       0         220 to 225
engine_ctrl     632       34        103 to 109
engine_tables   9         0         341 to 348
engine_llrmap   120       -         125 to 131
engine_unload   486       0         103 to 105
engine_datapath 1,778     -         522 to 537
engine_records  1,348     -         498 to 509
engine_update   8,257     2,145     429 to 443
engine          1,697     -         386 to 410
bf              3,102     145       374 to 394
=============== ========= ========= ===============

Many of the buffers sit on inputs that enter flops straight from the port,
such as the check records (cnu_update_rec) of engine_update, and on paths
from an input port to an output port, such as those of engine_ctrl.
The BC hold slack after extraction is 8.8 to 22.8 ps, mostly below the
20 ps that the repair aims at, because the repair works on the estimate of
global routing and the extracted routes take a few ps from it.

3.4 Whole block
---------------

lsh_top is also laid out whole from the same configuration and SDC, so
that the paths between units are timed. It runs with the size branch
LSH_REDUCED_TOP of lsh_pkg (8 queues of 16 entries and 16 slots) and
16 lanes in each engine, and on the RTL of 0a4e98b synthesizes to 380,919
cells, 69,731 flops and 207 macros. Fewer lanes save little, because most
of an engine does not scale with the lanes. At 8 slots the codeword buffer
maps to 144 fakeram7_128x64 tiles, and global routing over their rows
stayed over capacity, so that run was stopped.

The last run took the RTL of 0a4e98b with the port timing of section 1.1.
It routed with DRC 0 in 13 minutes, with WC setup 203.4 ps, WC hold 6.6 ps,
BC setup 963.3 ps and BC hold 4.3 ps spare, and 4,823 hold buffers against
a clock tree of 699 to 720 ps at the flops (WC). The latest WC path lies
inside lsh_retry, from the state of one slot to that of another (slot_q).
The tightest hold paths at both corners run from the AXI4-Lite write
inputs (s_axil_wdata, s_axil_awaddr) to their registers in lsh_regs, so
every path between units meets hold under the minimum port delays of 0, as
the unit budgets compose. This run also times the recovery and removal of
the reset tree from lsh_reset_sync, which meet with at least 449.0 ps
(recovery, WC) and 143.6 ps (removal, BC).

The paths between units were read from the routed layout of run 2 (release
1.2 RTL, ports timed from the ideal edge) with their worst slack. They are
listed below.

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

The routed netlist of the block has no equivalence proof. The equivalence
checker of the unit runs gave no answer on the block at run 2 (exit 2
after 21 minutes, 9,318 registers unpaired), because at this size the
synthesis tool packs its stages with gzip in a short form of its own, which
the checker reads neither packed nor unpacked, so its search runs without
hints. tools/flow.mk records the checker's words for both forms. A
synthesis at low effort packed its stages alike, and a ladder written by
hand from the synthesis tool's design dumps was refused.

make pnr therefore proves the run top with open tools (tools/README.rst,
section 5.1). Yosys writes AIGER models of the RTL and of the routed
netlist, with the macros cut out at their pins, and ABC's dsec proves them
sequentially equivalent. On lsh_intake this step proved the synthesized
netlist equal to its RTL, and it found a copy of that netlist not
equivalent in which the gate driving s_axis_desc_tready had been changed
from OA21 to AO21. On the block it has not ended. The run of eafca08 gave
no answer within its hour, and that of 6e5f190 was stopped after 38
minutes while the model of the RTL was still being built, at 11 GB. In the
run of 0a4e98b the model of the RTL was still being built after 60
minutes, at 11 GB, in the opt pass after memory_map, which had cut its 3.56
million cells to 3.27 million, and the proof had not started. The routed block therefore
has no equivalence result and does not pass.

4 Gate level
============

make gate runs the netlist of make synth in the main simulator with the
ASAP7 cell models and the macro models, and without cell timing. The last
run took the netlist of section 2, the whole block on the RTL of 0a4e98b
(1,212,150 cells). Flops and macros start unknown. Two tests run, listed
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

* The whole block was laid out only at reduced sizes (section 3.4), and
  its routed netlist was not proved equivalent. The paths between units
  are timed only at those sizes.
* lsh_engine ran whole at 64 lanes, and lsh_llrmap, lsh_dec_datapath and
  lsh_dec_update at reduced lane counts. lsh_sched and lsh_retry ran at
  reduced queue and slot counts.
* The recovery and removal of the reset tree were timed only in the
  reduced run of the whole block (section 3.4).
* The gate-level tests ran on the synthesized netlist of the block, not on a
  routed one, without cell timing, and only top_smoke and gate_reset ran.
* Only the WC and BC corners were timed, and no IR drop, antenna or
  KLayout DRC and LVS check was counted.
