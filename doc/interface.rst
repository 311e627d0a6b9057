==========================================
Lashio-LDPC Interface Specification
==========================================

1 Description
=============

Lashio-LDPC recovers NAND codewords that failed the first-pass hard decoder.
A job enters as a descriptor on one of 32 queues, is given one of 32 codeword
buffer slots, walks a programmable retry table that issues NAND reads at
chosen threshold offsets, gathers the returned sense data into 3-bit bins and
is decoded by a layered min-sum LDPC engine. Data whose decode converged and
whose CRC-32C matches is written to DRAM, and every accepted descriptor ends
with exactly one completion record in a DRAM ring.

A job can also ask for a first pass. Its codeword is then read once and
decoded by a bit-flipping engine that shares the code table, and only a
codeword that the first pass cannot decode goes on to the retry walk, in the
same job and slot.

The block has one clock and one reset. Everything seen at the ports and the
registers is specified here. The internal structure is described in the
architecture document.

2 Ports and parameters
======================

2.1 Parameters
--------------

The following parameters are fixed for this release. They are package
constants of the RTL.

============== ======= ==================================================
Name           Value   Meaning
============== ======= ==================================================
NUM_QUEUES     32      descriptor queues
QUEUE_DEPTH    16      descriptors held per queue
NUM_SLOTS      32      codeword buffer slots, the jobs in flight
NUM_ENGINES    2       min-sum decoder engines
FP_VISIBLE     4       first-pass visibility distance in columns, section 4.6
Z              256     circulant size, lanes per column
ADDR_W         40      AXI4 address width
AXI_ID_W       4       AXI4 ID width, all IDs are 0
AXIL_ADDR_W    16      AXI4-Lite address width
MAX_BURST      16      longest data burst in beats
============== ======= ==================================================

2.2 Port list
-------------

The top-level module is ``lsh_top``. Its ports are listed below. Every AXI
signal not listed (user, QoS, region, lock) is absent and takes its default.

======================= ===== ====== ==============================================
Port                    Dir   Width  Description
======================= ===== ====== ==============================================
clk                     in    1      clock, 425 MHz
rst_n                   in    1      asynchronous reset, active low
s_axil_aw*              in    16     AXI4-Lite write address (awaddr, awprot, awvalid, awready)
s_axil_w*               in    32     AXI4-Lite write data (wdata, wstrb, wvalid, wready)
s_axil_b*               out   2      AXI4-Lite write response (bresp, bvalid, bready)
s_axil_ar*              in    16     AXI4-Lite read address (araddr, arprot, arvalid, arready)
s_axil_r*               out   32     AXI4-Lite read data (rdata, rresp, rvalid, rready)
s_axis_desc_tdata       in    128    descriptor, one per beat
s_axis_desc_tvalid      in    1
s_axis_desc_tready      out   1
m_axis_rcmd_tdata       out   64     read command, one per beat
m_axis_rcmd_tid         out   19     {epoch, slot} of the read
m_axis_rcmd_tvalid      out   1
m_axis_rcmd_tready      in    1
s_axis_sense_tdata      in    256    one codeword column of sense bits per beat
s_axis_sense_tid        in    19     {epoch, slot} of the read
s_axis_sense_tuser      in    3      strobe index of the read
s_axis_sense_tlast      in    1      last beat of a packet
s_axis_sense_tvalid     in    1
s_axis_sense_tready     out   1
m_axi_aw*               out   40     AXI4 write address (awid, awaddr, awlen, awsize, awburst, awcache, awprot, awvalid, awready)
m_axi_w*                out   256    AXI4 write data (wdata, wstrb, wlast, wvalid, wready)
m_axi_b*                in    2      AXI4 write response (bid, bresp, bvalid, bready)
irq                     out   1      level interrupt, active high
======================= ===== ====== ==============================================

The master has no read channels. It drives AWBURST = INCR, AWSIZE = 5
(32 bytes), AWCACHE = 0011 and AWPROT = 000 on every burst.

3 Data formats
==============

3.1 Descriptor
--------------

A descriptor is one 128-bit beat of s_axis_desc. Its fields are listed below.
Reserved fields must be zero.

=========== ======== =====================================================
Bits        Field    Meaning
=========== ======== =====================================================
[3:0]       opcode   1 = recover a codeword, 2 = first pass, then recover,
                     other values are illegal
[8:4]       queue    queue 0 to 31
[11:9]      profile  decoder profile 0 to 7
[13:12]     ptype    page type 0 to 3, selects the retry table
[14]        noagg    the page has no aggressor wordline (section 5.9)
[15]        rebuild  rebuild the codeword from its XOR stripe when the walk
                     fails (section 5.10)
[31:16]     tag      returned in the completion record
[35:32]     channel  NAND channel
[39:36]     die      die on the channel
[55:40]     block    block on the die
[67:56]     page     page in the block
[71:68]     cw       codeword in the page
[73:72]     smap     stripe map 0 to 3, used when rebuild is set
[87:74]     --       reserved
[127:88]    dest     DRAM byte address of the 4,224-byte result, 32-byte aligned
=========== ======== =====================================================

A descriptor is illegal when its opcode is not 1 or 2, when a reserved bit is set,
when smap is not zero while rebuild is clear, or when dest[4:0] is not zero.

3.2 Codeword
------------

The codeword has 148 columns of 256 bits. Column c, lane z is codeword bit
256c + z. Columns 0 to 131 carry information and columns 132 to 147 parity.
The 4,224 information bytes are numbered so that byte b holds bits 8b to
8b + 7, bit 8b + j being bit j of the byte. Bytes 0 to 4,095 are user data,
4,096 to 4,219 metadata, and bytes 4,220 to 4,223 hold the CRC-32C of bytes
0 to 4,219, least significant byte first.

The CRC is CRC-32C (Castagnoli, reflected polynomial 0x82F63B78, initial
value 0xFFFFFFFF, final exclusive-or 0xFFFFFFFF). Its check value over the
ASCII string "123456789" is 0xE3069283.

3.3 Read command
----------------

A read command is one 64-bit beat of m_axis_rcmd. It asks the channel to read
one codeword with one read-level offset and to return it as one sense packet.
Its TID is the read's tag {epoch[13:0], slot[4:0]}, which the channel returns
as the packet's TID.

=========== ======== =====================================================
Bits        Field    Meaning
=========== ======== =====================================================
[3:0]       channel  from the descriptor
[7:4]       die      from the descriptor
[23:8]      block    from the descriptor
[35:24]     page     from the descriptor
[39:36]     cw       from the descriptor
[41:40]     ptype    from the descriptor
[44:42]     strobe   0 for the hard read, 1 to 6 for the extra strobes,
                     7 for the neighbor read of section 5.9
[52:45]     offset   signed read-level offset in threshold steps
[63:53]     --       reserved, driven 0
=========== ======== =====================================================

3.4 Sense packet
----------------

A sense packet is the beats of s_axis_sense up to and including the one with
TLAST. A well-formed packet has exactly 148 beats. Beat c carries column c,
tdata[z] being the bit read for codeword bit 256c + z. TID and TUSER are taken
from the first beat, TID being the read command's TID and TUSER its strobe
index.

The bin of a codeword bit is the number of a stage's reads that returned 1 for
that bit, 0 to 7. In a neighbor stage (section 5.9) the bin is {n, count},
where n is the bit of the neighbor read and count (0 to 3) is the number of
the stage's victim reads that returned 1. The order in which a stage's
packets arrive has no effect on the bins.

3.5 Completion record
---------------------

A completion record is one 32-byte beat written to the completion ring.

=========== ========== ===================================================
Bits        Field      Meaning
=========== ========== ===================================================
[15:0]      tag        from the descriptor
[20:16]     queue      from the descriptor
[23:21]     --         zero
[27:24]     status     section 6
[30:28]     --         zero
[31]        phase      ring phase, section 5.4
[37:32]     iters      iterations of the job's last min-sum decode, a
                       member decode included, or of its first pass when
                       fp_decoded is 1, and 0 otherwise
[39:38]     --         zero
[43:40]     stage      retry-table index of the last decode, 0 if none ran
[48:44]     decodes    number of decodes the job ran, 0 to 16
[53:49]     stalls     number of those decodes that ended stalled, section 4.5
[54]        fp_ran     a first-pass decode of the job gave a result
[55]        fp_decoded that first-pass decode converged and the CRC matched
[60:56]     members    member walks of a rebuild started, 0 to 30
[69:61]     mdecodes   counted decodes of those member walks, 0 to 480
[70]        restarted  the rebuild restarted from its first member
[255:71]    --         zero
=========== ========== ===================================================

Decodes, stage and stalls count only the min-sum decodes of the job's own
retry walk, also for a job that went on to a rebuild. Members, mdecodes and
restarted are zero for a job that did not enter a rebuild (section 5.10).
When fp_decoded is 1, stage, decodes and stalls are zero. fp_ran is 1 also
for a first pass that failed at once on a code table it cannot use (section
4.6).

3.6 Code table
--------------

The parity-check matrix is a 16 x 148 array of 256 x 256 circulants, each
either zero or a cyclically shifted identity. A circulant with shift s in base
row l and column c connects check r of layer l (r from 0 to 255) to codeword
bit 256c + ((r + s) mod 256).

The code table lists the nonzero circulants layer by layer as pairs. A pair
holds at most one even column (set A) and at most one odd column (set B).
Pairs are numbered 0 to 319 in table order, layer 0 first. A layer has 1 to 20
pairs, and the circulant at position p of a layer is set A of pair p/2 when p
is even and set B of pair (p - 1)/2 when p is odd.

=========== ======== =====================================================
Bits        Field    Meaning
=========== ======== =====================================================
[7:0]       a_shift  shift of the set-A circulant
[14:8]      a_col    set-A column index i, codeword column 2i
[15]        a_valid  the set-A circulant is present
[23:16]     b_shift  shift of the set-B circulant
[30:24]     b_col    set-B column index i, codeword column 2i + 1
[31]        b_valid  the set-B circulant is present
=========== ======== =====================================================

A column may appear at most once in a layer. The decode is bit-exact whatever
the order of pairs and layers, and the order changes only the cycle count.
An engine holds back a pair while a column it reads still waits for its new
APP value from an earlier layer. Columns that sit in consecutive layers
therefore cost cycles, fewest when they come early in the first of the two
layers and late in the second.

4 Decoding
==========

4.1 Channel values
------------------

Each codeword bit starts with a 5-bit signed channel value looked up from its
bin in one of 16 LLR tables of eight entries. The job's current retry stage
selects the table. A stage with tsel clear uses table 4 x ptype + llr_class,
and a stage with tsel set uses table llr_table (section 7.4).
The histogram of a load counts the bins over all 37,888 bits.

A positive value favours bit 0. The hard decision of a value x is 1 when x is
negative and 0 otherwise. APP values are 8 bits and start as the sign-extended
channel value.

4.2 Layer update
----------------

The decode runs layers 0 to 15 in order, one iteration per pass. Every value
below is saturated to the range -127 to 127 (sat), and sign(x) is 1 when x is
negative. For layer l with circulants at positions p and each lane r, the
update is as follows.

1. Each circulant reads the APP value of bit 256c + ((r + s) mod 256) (a).
2. The old check message is rebuilt from the layer's stored record. Its
   magnitude is min2 when p equals the stored index and min1 otherwise, and
   its sign is the stored sign product exclusive-or the stored sign of Q at
   position p. In the first iteration every old message is zero.
3. Q = sat(a - R_old).
4. Over the layer, min1 is the smallest \|Q\|, idx the lowest position holding
   it, min2 the smallest \|Q\| over the other positions, and S the
   exclusive-or of every sign(Q). For a layer of one circulant, min2 is 127.
5. The schedule entry gives k (1 to 16) and offset (0 to 3). Both minima are
   scaled as m' = max(0, floor(m x k / 16) - offset).
6. The new message at position p has magnitude min2' when p equals idx and
   min1' otherwise, and sign S xor sign(Q_p). The new APP value is
   sat(Q_p + R_new).
7. The record {min1', min2', idx, S} and every sign(Q_p) are stored for the
   next iteration.

4.3 Layer status and stopping
-----------------------------

The unsatisfied count of a layer is the number of lanes r for which the
exclusive-or of the hard decisions of the values read in step 1 is 1. A layer
is clean when its unsatisfied count is 0 and no new APP value has a hard
decision different from the value read.

The decode stops after the first layer that completes a run of 16
consecutive clean layers, counted in processing order across iteration
boundaries from the start of the decode. The decode has then converged, and
the hard decisions of the APP values after that layer are the decoded
codeword. The reported iteration count is the iteration (numbered from 1)
that holds the stopping layer.

A decode that has not stopped at the end of iteration cap, the cap of its
profile, has failed, and its iteration count is cap. A decode can also end
earlier as stalled (section 4.5), which is a failure as well.

4.4 Schedule profiles and bands
-------------------------------

Each job names one of eight profiles. A profile holds the cap (1 to 32), three
thresholds t1, t2 and t3, and a schedule entry (k, offset) for every
iteration i from 1 to 32 and band b from 0 to 3.

Iteration 1 uses band 3. For a later iteration i, U is the sum of the
unsatisfied counts of the 16 layers of iteration i - 1. The band is 3 when
U >= t3, else 2 when U >= t2, else 1 when U >= t1, else 0. Every layer of
iteration i uses entry (i, band).

A profile also holds a stall window W (0 to 15) and a stall margin M (0 to
255) for section 4.5. A window of 0 turns stall detection off, and the
decode then runs exactly as in release 1.0.

4.5 Stall detection
-------------------

A decode that stops making progress is ended early as stalled. U_i is the
sum of the unsatisfied counts of the 16 layers of iteration i, the sum that
also selects the band of iteration i + 1. The decode keeps two values: best,
the U of the iteration at which count was last cleared, and count, the
iterations since then without progress. Both are cleared when the decode
starts, and W and M are taken from its profile then.

At the end of iteration i the margin m = min(M, floor(best / 2)) is formed
from best before the update, and the first row of the table below that
applies is taken.

=========================== ===========================================
Condition                   Update
=========================== ===========================================
i = 1                       best = U_1, count = 0
U_i = 0                     best and count unchanged
U_i + m < best              best = U_i, count = 0
otherwise                   count = count + 1
=========================== ===========================================

A stall is found at the end of iteration i when W is not 0, count has
reached W and i is below the cap. The rule is applied when the status of
the last layer of iteration i arrives, after that layer has been counted
in the run of clean layers of section 4.3 and before any later layer.

- A stall found when the last layer of iteration i is not clean takes effect
  at once, and the decode ends after that layer.
- A stall found when that layer is clean waits for the run to end. It takes
  effect at the first later layer that is not clean, and the decode ends
  after that layer. If the run reaches 16 layers first, the decode stops as
  converged and no stall is reported.

A stalled decode has not converged. Its iteration count is the iteration
that holds the layer at which the stall took effect, and the APP values of
the layers after it are discarded as after a convergence stop. A decode
that reaches the end of iteration cap without a stall in effect fails at its
cap as before, also when count reaches W in that iteration. An abort that
meets a stall at the same layer ends the decode as aborted.

The examples below all have cap 8 unless stated.

=============================== ===========================================
W, M, U_1, U_2, ...             Outcome
=============================== ===========================================
W = 3, M = 0: 60, 6, 6, 7, 7    count is 3 at the end of iteration 5. If
                                layers 3 to 15 of iteration 5 are clean the
                                stall waits, and a decode whose layers 0 to 2
                                of iteration 6 are clean converges there.
W = 3, M = 8, cap 16:           best 300, 40, 7, then m = 3 and count 1,
300, 40, 7, 5, 3, 2             then best 3, then m = 1 and count 1. No
                                stall.
W = 3, M = 10: 100, 95, 92, 89  count 1, 2, then 89 + 10 < 100 clears it.
                                No stall.
W = 2, M = 0: 40, 30, 45, 0,    best 30, count 1, unchanged at U = 0, best
5, 8                            5, count 1. No stall.
W = 1, M = 0: 50, 50            stall found at the end of iteration 2.
=============================== ===========================================


4.6 First-pass decoding
-----------------------

The first pass decodes hard decisions with gradient-descent bit flipping.
It works on the decisions x and the channel's hard read y, 148 columns of 256
bits each, and on the syndrome S, 16 rows of 256 bits. The hard read is
taken from the bins of stage F (section 5.2), y being 1 for a bin that is
not zero. x starts equal to y, and S = H.y is formed before iteration 1. A
decode whose S is zero then has converged with 0 iterations.

The circulants of column c are its nonzero entries (l, s) in the code table.
The energy of bit z of column c is

  E = (x == y ? +1 : -1) + sum over (l, s) of (S_l[(z - s) mod 256] == 0 ? +1 : -1)

which lies between -5 and +5 for a column of weight 4. An iteration
processes columns 0 to 147 in order. Every bit of column c whose energy is
at most theta_i, the threshold of iteration i, is flipped in x, and each flip
is added modulo 2 into the row bit S_l[(z - s) mod 256] of every circulant of
the column.

The energies of column c are formed from S with the flips of every column at
least FP_VISIBLE columns earlier in processing order and none of the flips
of the three columns just before it. The order runs on across iterations, so
column 0 of iteration i + 1 sees the flips of column 144 of iteration i but
not those of columns 145 to 147. x of a column is always current, because a
column is processed again only 148 columns later.

The decode stops after the first column whose flips leave S zero. It has
then converged, and the decoded codeword is x with the flips of that column
and the columns before it. Flips of later columns are discarded. The
reported iteration count is the iteration that holds that column. A decode
whose S is not zero at the end of iteration cap has failed, with iteration
count cap.

The examples below use a column of weight 4 unless stated.

================================================ =================================
Case                                             Outcome
================================================ =================================
x = y, three of four checks unsatisfied          E = 1 + 1 - 3 = -1, flips when
                                                 theta_i is -1 or 0
x differs from y, all four checks unsatisfied    E = -1 - 4 = -5, flips at every
                                                 threshold
column 147 (weight 1), x differs from y, its     E = -1 + 1 = 0, flips when
check satisfied                                  theta_i is 0
iteration 2, the flips of column 37 leave S      converged, iteration count 2,
zero, and columns 38 to 40 would flip            the flips of columns 38 to 40
                                                 are discarded
column 5 of an iteration                         sees the flips of columns 0 and 1
                                                 of that iteration, not those of
                                                 columns 2 to 4
================================================ =================================

The first pass uses a view of the code table by column, with up to four
circulants a column. The view is built when CTRL.ENABLE is set after a write
to CODE_PAIR or CODE_LAYER, and at no other enable. A code table that gives a
column more than four circulants is legal for the min-sum engines but cannot
be used for the first pass, and STATUS.FP_UNUSABLE then reads 1 until a later
view is built from a table that can. The build takes one cycle for each pair
and one for each layer, and FP_UNUSABLE takes the result of a view when its
build ends, about 350 cycles after the write that sets ENABLE for a table of
320 pairs. A first-pass job dispatched while FP_UNUSABLE is set fails its
first pass at once with iteration count 0, and FP_UNUSABLE is logged then, so
a system that sends only opcode 1 sees no event.

Each profile holds a first-pass cap (1 to 32) and a threshold theta_i from
-5 to 0 for every iteration i from 1 to 32, in the banked FP_PROFILE window
(section 7.4). A first-pass decode takes 148 engine cycles an iteration.
Counted from its start, it ends within one capped first-pass decode,
148 x (cap + 1) + 16 cycles.

5 Job processing
================

5.1 Admission
-------------

A descriptor is accepted only while CTRL.ENABLE is set. An illegal descriptor
is completed at once with BAD_DESCRIPTOR, a descriptor for a disabled queue
with QUEUE_DISABLED and one for a queue that holds 16 descriptors with
QUEUE_FULL, checked in that order. The others are queued in arrival order.

The head of a queue is admitted when the queue is enabled, holds fewer slots
than its cap, and either holds fewer slots than its reservation or a slot is
free beyond the unused reservations of the other enabled queues. The unused
reservation of a queue is its reservation minus the slots it holds, when that
is positive. Admission gives the job a free slot and latches the active table
bank, which the job uses for all its stages.

5.2 Retry walk
--------------

A job walks the retry table of its page type, which holds 1 to 16 stages. The
walk starts at stage 0, or at the history-cache stage (section 5.6) limited to
the table's last stage, runs upward, wraps from the last stage to stage 0, and
ends after one decode for every stage of the table. A job therefore counts
at most one decode for each stage of its table, also after a control fault,
because a stage is restarted after a fault only when no decode of it was
counted. The repeat of a stage after a codeword-buffer parity error and the
repeat of a decode after an engine fault (section 10) are not counted as
decodes. Each of them happens at most once for a job, because a second
parity error or a second fault ends it, so a job of a table of L stages is
handed to an engine at most L + 2 times, starts at most L + 2 stages and
uses at most L + 2 capped decodes of engine time. A job of opcode 2 is
handed to the first-pass engine and starts stage F at most three times (a
parity error on the first-pass load, then a fault on its repeat), and in all
at most L + 3 times, because the allowances are those of the job. The
time a job waits for sense data, a ready list or the output is not bounded
by the block.

A stage holds a signed read offset o, a strobe count code (0, 1, 2 or 3 for
0, 2, 4 or 6 strobes), an unsigned step, an LLR table choice and a neighbor
flag with a neighbor page type (section 5.9). Every stage starts
by advancing the slot's epoch by one, modulo 2^14, and issues its hard read and
then its strobes in index order, and a neighbor stage then its neighbor read
(section 5.9), all tagged with {epoch, slot}. The hard read
has offset sat8(o + t), where t is the job's tracked offset and sat8 limits
to -128 to 127. Strobe j has offset sat8(o + t + d_j), with d_j equal to
-step, +step, -2 step, +2 step, -3 step and +3 step for j = 1 to 6.

When every read of the stage has returned, the bins are mapped and decoded
in an engine. The outcome of the decode is taken as follows.

===================================== ==========================================
Outcome of the decode                 Next step
===================================== ==========================================
converged, CRC matches, writes OKAY   job ends OK
converged, CRC matches, write error   job ends DMA_ERROR
converged, CRC mismatch               next stage, or CRC_MISMATCH after the last
not converged, stalled or at its cap  next stage, or UNCORRECTABLE after the last
===================================== ==========================================

The stalls field of the completion record counts the job's counted decodes
that ended stalled, so it never exceeds decodes.

A job of opcode 2 runs stage F before the walk. Stage F starts like any
stage, by advancing the epoch, and issues one read, the hard read (strobe
0) at offset sat8(o + t) of the stage s at which the walk would start, so a
block with a history-cache entry is read at its cached offset first. Stage F
never reads a neighbor, also when stage s is a neighbor stage. When
the read has returned, the job is decoded by the first-pass engine (section
4.6) with the cap and thresholds of its profile. Its outcome is taken as
follows.

===================================== ==========================================
Outcome of the first pass             Next step
===================================== ==========================================
converged, CRC matches, writes OKAY   job ends OK, fp_decoded = 1
converged, CRC matches, write error   job ends DMA_ERROR, fp_decoded = 1
converged, CRC mismatch               the walk starts at stage s
not converged, or table unusable      the walk starts at stage s
===================================== ==========================================

The walk then runs exactly as for opcode 1, with a new epoch and every read
of stage s. The read of stage F is not reused. The first-pass decode is not
counted in decodes. A buffer parity error on its load repeats stage F once,
and a first-pass engine fault repeats its decode once, each sharing the
job's single allowance of section 10. A first-pass success writes no
history-cache entry, and a first-pass failure leaves the entry as it is.

5.3 Sense data
--------------

A sense packet names a slot and an epoch in its TID and a strobe in its
TUSER. It counts as the return of one read of the slot when it is the first
packet of its strobe in the slot's current stage and the slot has a read
outstanding. A strobe has been received in a stage once a packet of it has
counted there. Any other packet is dropped without counting, so a repeated or
late packet never stands in for a read that is still in flight.

A packet, a copy included, that reaches the port within 2^20 cycles of the
read command it answers is classified against the stage of that read or a
later one, and is never taken as the read of a later stage. The epoch is 14
bits wide. A slot whose next stage would begin the other half of its epoch
range waits before that stage until 2^20 cycles have passed since it began
its current half, so it never takes an epoch value again within 2^20 cycles.
This wait only binds when a slot starts more than 8,192 stages in 2^20
cycles, and no throughput figure depends on it. A packet that arrives later
than 2^20 cycles after its read can be taken as the read of the current
stage.

s_axis_sense accepts a beat in every cycle while the packets are 148 beats
long. Shorter packets can lower the rate, because their merges meet in the
codeword buffer's banks, and a decoder load that has waited 8 cycles for a
bank is then served ahead of them.

A packet is classified at its first beat by the first row of the table below
that applies to it.

=============================================== ==========================================
Packet                                          Handling
=============================================== ==========================================
block disabled (STATUS.DISABLED)                dropped, not counted
epoch not the slot's current epoch              dropped, not counted, STALE event
strobe already received in the current stage    dropped, not counted, DUPLICATE event
slot has no read outstanding                    dropped, not counted, STALE event
stage left, or strobe not read in the stage     counted, dropped, STALE event
length not 148 beats                            counted, merged up to beat 148, the stage
                                                fails, MALFORMED event
otherwise                                       counted, merged into the slot
=============================================== ==========================================

A stage issues its reads only when its slot has no read outstanding, so no
read of an older epoch is in flight when a stage starts and a packet of an
older epoch is always a late copy. The strobes received in a stage are kept
until the slot's next stage starts. A repeat of one of them is therefore a
duplicate also after the stage has gone on to its decode, and also after its
job has ended, until the slot starts another stage. Strobe indices 0 to 7 are
all tracked, so a repeat of a strobe that the stage did not read is a
duplicate as well.

A stage has returned when the packets counted in it number its reads. The
bins then hold the strobes merged. A packet shorter than 148 beats merges
only the columns it carries. A column that no earlier packet of the stage
reached is written from the packet alone, without a read of the buffer, so a
stage never takes bins of an earlier job and a short packet causes no
BUF_PARITY. A strobe that the stage did not read counts
in place of one that it did, so the last of the stage's reads to arrive finds
no read outstanding and is dropped as STALE.

A stage is left when its job ends, or a control fault restarts it, before all
of its reads have returned. Its packets go on counting until its reads have
returned, but none of them merges. A packet whose stage is left during its
beats has counted at its first beat and is logged STALE at its end. A stage
whose packets have all returned, one of them malformed, ends the job with
SENSE_ERROR.

A slot whose job has ended stays allocated until its last outstanding read
has returned, so a late packet never merges into a later job. A slot whose
job has ended and which still has a read outstanding 2^20 cycles after the
end is quarantined until reset. It is not released, it no longer counts in
BANK_USE, and READ_LOST is logged once with the slot. An abort of its queue
therefore completes only after reset.

5.4 Completion ring
-------------------

Completion records go to a ring of 2^RING_SIZE entries of 32 bytes at
RING_BASE. The block writes the record at index RING_PROD and then advances
RING_PROD, wrapping to 0. The ring is full when RING_PROD + 1 equals RING_CONS
modulo the ring size, and a record then waits until software advances
RING_CONS. Software may see a record in memory before its write response
has reached the block and move RING_CONS past it, and the ring then counts as
full until the block advances RING_PROD. The phase bit is 1 during the first
pass over the ring after
RING_BASE or RING_SIZE is written, and flips each time RING_PROD wraps.

Completions are written in the order jobs end, which need not be descriptor
order. Every accepted descriptor gets exactly one record. A job's record is
written only after every data burst of that job has its B response.

5.5 Data writes
---------------

A successful job writes its 132 information columns as 4,224 bytes at dest,
column c at dest + 32c. The write is split into INCR bursts of at most 16
beats that never cross a 4 KiB boundary. Records are single-beat bursts.
A data burst answered with SLVERR or DECERR ends the job with DMA_ERROR once
every burst of the job has its response. A record answered with an error is
logged as RING_WRITE_ERR and still counts as written.

5.6 History cache
-----------------

The history cache has 4,096 entries. The entry of a job has index
block[11:0] xor {channel, die, 4'b0000} and matches when it is valid and its
tag {channel, die, block[15:12], ptype} equals the job's. A job looks its
entry up at admission. A hit gives the start stage and the tracked offset t.
A miss gives stage 0 and t = 0.

A job that ends OK writes its entry with the stage that succeeded and a new
tracked offset. For a stage with strobes, count n strobes, the histogram of
its load has h_lo = h[n/2 + 1] and h_hi = h[n/2]. A neighbor stage folds the
bins of both neighbor bits first, so h_lo = h[n/2 + 1] + h[n/2 + 5] and
h_hi = h[n/2] + h[n/2 + 4], compared at full width. The new offset is
sat8(t + step) when h_lo > h_hi, sat8(t - step) when h_hi > h_lo, and t
otherwise. A stage without strobes keeps t. A job that ends UNCORRECTABLE or
CRC_MISMATCH clears its entry, and COMMIT clears the whole cache. An entry is
updated when the job's end is passed to the output, before its record is
written, so a job admitted after a record has been seen finds that update.

5.7 Engine scheduling
---------------------

Ready jobs are dispatched to the engines by weighted deficit round robin
charged in engine cycles. Each queue has a weight (QCFG.WEIGHT) and a
signed deficit. A queue is eligible when it has a ready job and a deficit
of zero or more. A dispatch charges the queue C, the engine cycles of one
capped decode of the job's profile. The unused part of C is refunded when
the decode ends, and all of it when the loaded job is revoked. C_max is C
of the longest profile of the active bank.

A queue that is decoding on one engine is not dispatched into the idle bank
of an engine that is decoding another queue, unless its weight is larger
than the other queue's weight (as it was when that decode was dispatched).
A job dispatched so is loaded across. The pick takes the eligible queues
that may enter a free bank in round robin, and places the job in the lowest
free bank open to an eligible queue.

A top-up is made when no backlogged queue is eligible, and also while no
queue has a ready job. Every backlogged queue gains its credit,
(weight x QUANTUM) >> s. While a free bank is open to a backlogged
queue, only the eligible queues that may enter a free bank count, so a
queue barred from every free bank can gain credit while it is eligible. The
shift s is the smallest value from 0 to 15 for which (W_max x QUANTUM) >> s
is at most C_max, where W_max is the largest weight of the 32 queues. Every
credit is therefore at most C_max and in proportion to the weight, give or
take one engine cycle of rounding. A queue that may enter a free bank is in
debt at a top-up, so its top-up is never clipped. A queue barred from every
free bank keeps at most 2 x C_max, and a top-up that would raise it further
stops there. Such a queue is decoding on another engine and has no larger
weight than the queues decoding on the engines of the free banks, so the
limit takes credit only from a queue that keeps an engine of its own. One
top-up is made per cycle, and a queue owes at most C_max, so it is eligible
again after at most C_max / credit top-ups. A weight or QUANTUM of 0 gives
no credit, so both must be at least 1. The shift is formed again within six
cycles of a write to QCFG, QUANTUM or a profile cap, and in those cycles a
credit is limited to C_max. Refunds are not limited, so a deficit can also
grow by the charges the queue has in flight. A queue with no job listed or in
dispatch loses a positive deficit. A queue in debt with no ready job gains
its credit at each top-up up to a deficit of zero, and never more, so a queue
that drains between its jobs pays back the cost of each decode at the rate
of its weight, as if it had stayed backlogged, and its weight sets its share.

An engine holds at most one decoding job and one loaded job. When a decode
ends and the loaded job belongs to the same queue as that decode or was
loaded across, the loaded job is checked against the other queues. It is
revoked to the head of its ready list only for an eligible queue that is not
the queue of the ending decode, holds no job on another engine and started
its last decode before the last decode of the loaded job's queue. A refund
that lands in the cycle of the check counts toward eligibility. A job loaded
across belongs to a queue that held a job on an engine, or on its way to
one, when the job reached the head of its ready list, so its revoke costs no
job a latency bound.

A job of a queue that holds no job on an engine waits for at most one decode
that it did not choose. It is placed in a free bank if there is one.
Otherwise, when every engine is decoding, every loaded job follows a decode
of its own queue or was loaded across, and the loaded job behind the first
decode to end is revoked for it if the waiting queue started its last decode
before that job's queue. Beside one other queue this always holds, because
that queue has started a decode on the engine of the waiting queue's last
decode since. The job starts once it is loaded, so it waits for the rest of
one decode in progress plus its own load, at every weight and QUANTUM from 1
up. Beside two or more other queues, the queue of the loaded job behind the
first decode to end may have started no decode since the waiting queue's
last decode. That job is then not revoked, and the waiting job can wait for
the rest of that decode and one more. The check is made one cycle ahead of
the end, so a job that becomes ready in the last cycle of a decode, or while
a job picked before it is on its way to the ending engine, waits for the
next decode end instead. At equal weights a backlogged queue that decodes on
one engine keeps that engine. It is not loaded behind another queue's
decode, and no other queue decoding on an engine enters the idle bank of
that engine. A queue of larger weight enters that bank whenever it is
eligible and the round robin picks it, so the deficits divide the two
engines by weight. The light queue of use case 2 meets the requirement's
latency bound by these rules, both when it holds one job at a time and when
it is backlogged beside the heavy queue at an equal weight. Fed one job at a
time, the light queue owes at most the engine cycles of its own last decode
once that decode has ended, which in use case 2 is less than half of the
capped decode charged to the heavy queue. The end frees a bank, and the
backlogged heavy queue is charged a capped decode for the job placed in it.
Each top-up raises both queues by the same credit, so the light queue is out
of debt no later than the heavy queue. Its next job is therefore eligible
when it is ready or before the heavy queue can be dispatched again, and it
waits for at most one decode as above.

First-pass jobs are dispatched to the first-pass engine by a deficit round
robin of their own, charged in first-pass engine cycles, with the weights
and QUANTUM of the queues and a signed first-pass deficit per queue. A
queue is eligible when it has a first-pass job ready and a first-pass
deficit above zero. A dispatch charges C_F, one capped first-pass decode of
the job's profile (section 4.6). When the decode ends, the unused part of
C_F is refunded if it is more than 16 cycles, the drain that C_F allows. A
first pass that runs to its cap takes at least 148 x (cap + 1) cycles, so it
is charged C_F in full. A top-up is made in every cycle in which the
first-pass engine has a free bank and no queue is eligible, also when no
queue has a first-pass job ready. Each queue with a first-pass job ready
gains its top-up. Each queue in first-pass debt without one is raised by its
top-up up to zero and never gains credit from it, so a queue pays back its
debt at its weight while it is away. The top-up of a queue is its weight x
QUANTUM divided by 2^k, rounded down and at least 1. Here k is the smallest
shift that brings the largest weight x QUANTUM of all queues to C_Fmax or
below, and C_Fmax is the C_F of the profile with the highest first-pass cap.
For example, a weight of 1 on every queue, QUANTUM 1,024 and a cap of 2 on
every profile give a C_Fmax of 460, a k of 2 and a top-up of 256. Top-ups
keep the ratio of the weights, and because a top-up finds every queue it
raises at zero or below, no first-pass deficit is raised above C_Fmax by a
top-up. A queue whose first-pass jobs run out keeps a negative first-pass
deficit and loses a positive one. The first-pass engine holds one decoding
and one loaded job and revokes neither. A job that a first-pass engine fault
returns goes to the head of its queue's first-pass ready list.

A ready first-pass job waits behind at most two first-pass decodes of other
queues when one other queue has first-pass jobs, each of them runs to the
cap of the longest profile, and the waiting queue owes less than its top-up.
A top-up leaves at most C_Fmax and a first pass that runs to its cap earns
no refund, so a dispatch at the longest cap leaves its queue at zero or
below, and that queue is eligible again only after another top-up. A top-up
raises every queue with a job ready, so the waiting queue is eligible from
the first top-up after its job is ready, no later than the other queue, and
the round robin then takes it unless its own job was granted last. A top-up
waits for a free bank because a queue topped up while both banks are full
keeps its credit until the next free bank and would take that bank ahead of
a queue that became ready in debt.

A queue fed one first-pass job at a time returns owing the cost of its last
first pass, C_F less its refund, less the top-ups made since that first pass
was dispatched. The bound covers it when that debt is less than its top-up,
as it is after every first pass shorter than the top-up. A queue that
returns owing more waits until top-ups have paid its debt, and the bound
does not hold for it. Beside one other queue whose first passes all run to
the longest cap, the top-ups made for each first pass of the other queue
raise the waiting queue by about C_Fmax x W / W_other, where W and W_other
are the weights of the waiting and the other queue. The job can then wait
behind about its debt divided by that amount more first passes of the other
queue than the bound gives, which is the share that the weights give the
queue.

5.8 Abort and watchdog
----------------------

Writing 1 to a bit of QUEUE_ABORT clears the queue's QUEUE_ENABLE bit and
ends with ABORTED every job of the queue whose data write has not begun,
queued descriptors included. The QUEUE_ENABLE bit cannot be set again until
the queue's ABORT_DONE bit is set, and a write of 1 to it before then is
answered OKAY and leaves it 0. A job's data write has begun once its
converged decode (not a member decode of a rebuild) has been passed to the
output for its CRC check, up to about 170 cycles before its first data
burst. A job whose data write has begun completes with its own status.
ABORT_DONE of the queue is set when its last job has ended and its slots
are free. Software enables the queue again afterwards if it wants more of
its descriptors.

The watchdog of a job is armed at admission with WATCHDOG cycles. On expiry
the job is ended with TIMEOUT in the same way as an abort of that job alone.
Both also end a job in stage F, on a first-pass ready list or in the
first-pass engine, which drops a loaded job and stops a decode within a few
cycles.

The stop of an abort or a watchdog expiry reaches a min-sum job wherever it
is. A job on a ready list is dropped from it, a loaded job is dropped by its
engine, and a decode stops at the next layer boundary. A job that the stop
meets between its pop from the ready list and its hand-over to an engine is
revoked as soon as the engine holds it, before its decode can start, and then
leaves as a drop. This also holds for a job that an engine fault has sent
back to its ready list, so such a job ends ABORTED or TIMEOUT without a
counted decode.

5.9 Neighbor stages
-------------------

Programming the next wordline of a block (the aggressor) shifts the
threshold voltages of the cells below it by an amount that grows with the
level the aggressor cell was programmed to. A neighbor stage reads the
aggressor page beside its victim reads, and the bin of each codeword bit
then holds the aggressor bit above the victim count, so that an LLR table
can give each bit a channel value that accounts for its shift.

A stage is a neighbor stage when the nbr flag of its RETRY entry is set. Its
strobe code is 0 or 1, so it has one or three victim reads, and the RETRY
write that would give it more is refused (section 7.4). The stage issues its
hard read and strobes as any stage, and then one neighbor read, a read
command with the fields below and the stage's tag.

=========== ==========================================================
Field       Value in the neighbor read
=========== ==========================================================
channel     from the descriptor
die         from the descriptor
block       from the descriptor
page        page + delta
cw          from the descriptor
ptype       nptype of the stage
strobe      7
offset      the pair's neighbor offset, not moved by the tracked offset
=========== ==========================================================

The pair is the NEIGHBOR entry of the descriptor's ptype and the stage's
nptype, taken from the bank that the job latched at admission. Its signed
page delta, signed neighbor offset and nbit are given in section 7.4. The
aggressor page is page + delta computed without wrap, so the block makes no
assumption about how pages map to wordlines.

The job has no aggressor when the descriptor's noagg bit is set or when
page + delta lies outside 0 to 4,095. A neighbor stage of such a job issues
no neighbor read, and every bin of the stage takes the pair's nbit as its
neighbor bit, so the bin is {nbit, count}.

The neighbor read is one of the stage's reads in every rule of the block. It
counts in the stage's outstanding reads, its packet is classified by section
5.3 like any other (a strobe-7 packet for a stage that issued no neighbor
read is a strobe not read in the stage), and the stage has returned when its
1 + strobes + 1 packets have counted. Abort, watchdog expiry, quarantine,
sense errors, a parity error's reissue and a control fault's restart treat
it as they treat a victim read, so a reissued or restarted neighbor stage
reads its neighbor again. The bins are merged by adding 1 for a victim read
and 4 for a neighbor read that returned 1, so the packets merge in any order
with the same result and the count never reaches the neighbor bit. The
histogram of the load counts all eight bins, and the tracked offset folds
them as section 5.6 gives.

A retry table without a neighbor stage, with descriptors of release 1.2,
behaves exactly as release 1.2.

5.10 Cross-die rebuild
----------------------

A codeword whose walk fails can be rebuilt from its XOR stripe. A stripe is
the same block, page and codeword on up to 16 dies of a superblock, and one
of its members, the parity member, was programmed with the XOR of the other
members' codewords. The code is linear, so the XOR of the other members'
decoded codewords is the lost codeword, and its CRC-32C checks the result.

A stripe map is 16 entries of the STRIPE window (section 7.4), each with a
valid bit, a parity bit, a channel and a die. A job names a map with smap
and takes it from the bank it latched at admission. Every member has the
descriptor's block, page, cw and ptype. The data members are the valid
entries without the parity bit, N of them, and the members of a job are
the valid entries other than the job's own, M of them. A map can be used
for a job when all of the following hold:

* the valid entries name distinct (channel, die) pairs,
* exactly one valid entry has the parity bit,
* the job's own (channel, die) is a valid entry without the parity bit,
* at least one other valid entry has no parity bit.

A map that breaks one of these rules is not used. Note that CRC-32C with
its initial value and final exclusive-or is affine, so the XOR of an odd
number of information parts again carries a matching CRC. The CRC checks of
this section therefore cannot catch a map that names the wrong members by
an even number, and the block trusts the map for that.

Entry. A job with rebuild set whose walk ends UNCORRECTABLE or CRC_MISMATCH
does not end. Its history-cache entry is cleared as for a failing job, and
its map is checked. A job whose map cannot be used ends BAD_STRIPE at once
and issues no member read. Any other job keeps its slot and waits for the
rebuild accumulator, of which the block has one. Every other ending of the
walk (OK, ABORTED, TIMEOUT, SENSE_ERROR, BUF_PARITY, CTRL_FAULT, DMA_ERROR)
is as in section 5.2, and a job with rebuild clear never enters a rebuild.

Grant. When the accumulator is free it is granted to a waiting job by round
robin over queues, starting after the queue granted last, and within the
queue to its waiting slot that follows the slot last granted for that queue,
in slot order. The owner keeps the accumulator until it ends. A waiting job
therefore waits behind at most one rebuild of each other queue for each
waiter of its own queue that is granted before it, and behind the rebuild
in progress. The grant sees a waiting job from the fourth cycle after its
map check, so a job that starts to wait within three cycles of the
accumulator becoming free can be passed over once by a waiter of another
queue.

Members. The owner reads and decodes each of its members in map order, from
entry 0 upward, one at a time, in its own slot. A member walks the retry
table of the job's page type in the job's bank as a job of opcode 1 would
(section 5.2), with the job's profile. It starts at the stage and tracked
offset of its own history-cache entry, whose index and tag are formed from
the member's channel and die and the descriptor's block and ptype (section
5.6), or at stage 0 with t = 0 on a miss, and it ends after one decode for
every stage of the table. Its read commands carry the member's channel and
die, and every other field as section 3.3 and section 5.9 give them, so a
neighbor stage reads the aggressor page on the member's die, and the
descriptor's noagg bit holds for every member. A member runs no stage F.
Member decodes are dispatched from the job's queue and charged to it
(section 5.7), and every rule of sections 5.3, 5.8 and 10 applies to a
member stage as to a stage of the walk.

A member decode that converges is unloaded to the output and its CRC is
checked. A data member matches when the CRC-32C of its bytes 0 to 4,219
equals bytes 4,220 to 4,223, as in section 3.2. The parity member's CRC
field is the XOR of the N data members' fields, so the parity member
matches under the same rule when N is odd, and when N is even it matches
when its CRC-32C XOR 0xA68164CE (the CRC-32C of 4,220 zero bytes) equals
bytes 4,220 to 4,223. The outcome of a member decode is taken as follows.

===================================== ==============================================
Outcome of the member decode          Next step
===================================== ==============================================
converged, CRC matches                the member's 132 information columns are
                                      XORed into the accumulator (the first member
                                      of a pass writes them), the member's
                                      history-cache entry is written as section 5.6
                                      gives, and the next member starts
converged, CRC mismatch               the member's next stage
not converged, stalled or at its cap  the member's next stage
===================================== ==============================================

A member whose walk ends without a match clears its history-cache entry and
ends the job with REBUILD_MEMBER. After the last member the output checks
the CRC-32C of the accumulator under the data-member rule. A match writes
the accumulator to dest as section 5.5 gives and ends the job REBUILT, or
DMA_ERROR on an error response. A mismatch writes nothing and ends the job
REBUILD_CRC. Every member converged, so the rebuilt codeword has a zero
syndrome. Because the CRC is affine, a member that miscorrects to a word
with a matching CRC also leaves a matching CRC in the accumulator, so that
job ends REBUILT with data that differs from the lost codeword. REBUILD_CRC
shows a fault of the accumulator that its parity did not detect.

Bounds. A job with M members runs at most L decodes of its walk and, with
the one restart below, at most 2 x L x M member decodes, where L is the
length of its retry table, besides the repeats of section 5.2 that its
single parity and fault allowances permit. The completion record gives the
member walks started (members, at most 2 x M = 30) and their counted
decodes (mdecodes, at most 2 x L x M = 480).

Watchdog. The job's watchdog is held while it waits. It is armed again with
REBUILD_WATCHDOG cycles when the job takes the accumulator and at a restart,
and its expiry then ends the job TIMEOUT as in section 5.8. REBUILD_WATCHDOG
has no off value and resets to its largest value, so a member read that
never returns ends its owner, and the accumulator is freed.

Stops. An abort of the queue ends a waiting job ABORTED. An abort or a
watchdog expiry reaches an owner in a member stage as it reaches any stage
(section 5.8), and the job ends ABORTED or TIMEOUT once no unit holds it.
A stop that meets the XOR pass of a member takes effect when the pass ends.
A stop that meets the final pass takes effect at its verdict: a write that
has begun completes, and the job ends REBUILT or DMA_ERROR, while a CRC
mismatch, or a parity error found before the write began, ends it with the
stop's status. The accumulator is freed in the cycle the owner ends.

Faults. A control fault in the slot's rebuild state or in the output's
owner register or XOR pass, and an accumulator parity error found before
the final write began, restart the rebuild from its first member: the
REBUILD_WATCHDOG is armed again, every member walk starts again from its
history-cache entry, and the first member of the new pass writes the
accumulator. A restart uses the job's fault allowance, or for a parity
error its parity allowance, of section 10, so the second such event on the
job ends it CTRL_FAULT or BUF_PARITY. A control fault or an accumulator
parity error after the final write has begun ends the job at once with
CTRL_FAULT or BUF_PARITY, like any job whose data write has begun. A fault
of a member stage's slot phase, an engine fault on a member decode and a
codeword-buffer parity error on a member load are handled as for any stage.
The accumulator's parity is checked on every read, and an error is logged
as BUF_PARITY of unit 8 with the owner's slot.

A descriptor with rebuild clear behaves exactly as in release 1.3.

6 Status codes
==============

The status field of a completion record takes the values below.

====== ================= ====================================================
Value  Name              Returned when
====== ================= ====================================================
0      OK                decoded, CRC matched, data written
1      UNCORRECTABLE     the last stage's decode did not converge
2      CRC_MISMATCH      the last stage's decode converged with a CRC mismatch
3      ABORTED           the queue was aborted before the job's data write
                         began (section 5.8)
4      QUEUE_FULL        the queue held 16 descriptors
5      QUEUE_DISABLED    the queue was disabled at arrival
6      BAD_DESCRIPTOR    the descriptor was illegal
7      TIMEOUT           the job's watchdog expired
8      SENSE_ERROR       a malformed sense packet arrived for the stage
9      BUF_PARITY        a second codeword-buffer parity error
10     CTRL_FAULT        a second control-logic fault on the job
11     DMA_ERROR         a data burst got an error response
12     REBUILT           rebuilt from the stripe, CRC matched, data written
13     REBUILD_MEMBER    a member's walk ended without a decode whose CRC
                         matched
14     REBUILD_CRC       the accumulator's CRC did not match
15     BAD_STRIPE        the walk failed and the stripe map cannot be used
====== ================= ====================================================

A completion for status 4, 5 or 6 has iters, stage, decodes and stalls
zero.

7 Registers
===========

7.1 Access
----------

The register space is 64 KiB of 32-bit registers on s_axil. Writes to
registers honour WSTRB. Writes to table windows need WSTRB = 1111. A response
is SLVERR, with no effect, for an unmapped address, a partial window write, a
value out of range and a window write to a bank that jobs hold. A write to
RING_BASE_LO, RING_BASE_HI, RING_SIZE, CODE_PAIR or CODE_LAYER while
STATUS.DISABLED is clear is answered SLVERR in the same way. A write to a
register of several fields is refused whole when any field is out of range.
Reads of windows return 0 with OKAY. A read and a write are served
independently. A read in the same cycle as a write to the same register
returns the old value.

Bits outside the fields of a register or a window entry are ignored on write
and read as zero, and the low two address bits are ignored. Range checks
apply to the value after WSTRB merging. A write to a read-only register is
SLVERR with no effect, and a read of an unmapped address returns 0 with
SLVERR. COMMIT reads as 0.

7.2 Control and status
----------------------

The control and status registers are listed below with their reset values.

======= ============== ====== ========== ==========================================
Offset  Name           Access Reset      Fields
======= ============== ====== ========== ==========================================
0x000   ID             RO     0x4C534831
0x004   VERSION        RO     0x00010400 [31:16] MAJOR, [15:8] MINOR, [7:0] PATCH
0x008   CTRL           RW     0          [0] ENABLE
0x00C   STATUS         RO     0x1        [0] DISABLED, [1] ACTIVE_BANK, [2] FATAL,
                                         [3] FP_UNUSABLE, [13:8] SLOTS_USED
0x010   COMMIT         WO     --         write [0] = 1 to flip ACTIVE_BANK
0x014   BANK_USE       RO     0          [5:0] jobs holding bank 0, [21:16] bank 1
0x018   WATCHDOG       RW     0          job limit in cycles, 0 = off
0x01C   QUANTUM        RW     64         [15:0] credit per weight unit
0x020   QUEUE_ENABLE   RW     0          one bit per queue
0x024   QUEUE_ABORT    W1S    0          one bit per queue, reads 1 while aborting
0x028   ABORT_DONE     W1C    0          one bit per queue
0x02C   REBUILD_WDOG   RW     0xFFFFFFFF rebuild limit in cycles, 1 or more
0x030   IRQ_STATUS     W1C    0          [0] COMPLETION, [1] ERROR, [2] ABORT_DONE,
                                         [3] FATAL
0x034   IRQ_ENABLE     RW     0          same bits
0x038   IRQ_COALESCE   RW     0x1        [7:0] COUNT, [31:8] TIMER cycles, 0 = off
0x040   RING_BASE_LO   RW     0          [31:5] address bits 31:5
0x044   RING_BASE_HI   RW     0          [7:0] address bits 39:32
0x048   RING_SIZE      RW     0          [3:0] log2 of entries, 1 to 15
0x04C   RING_PROD      RO     0          [15:0]
0x050   RING_CONS      RW     0          [15:0]
0x060   ERRLOG         RO     0          [31] VALID, [19:16] UNIT, [12:8] SLOT,
                                         [3:0] CODE, a read removes the entry
0x064   ERR_COUNT      RO     0          [15:0] events logged, saturating
0x100   QCFG[q]        RW     see text   at 0x100 + 4q: [7:0] WEIGHT, [13:8] RESERVATION,
                                         [21:16] CAP
0x200   QCOUNT[q]      RO     0          at 0x200 + 16q: +0 DONE, +4 FAIL, +8 ITERS,
                                         +12 RETRIES
0x400   QSTALL[q]      RO     0          at 0x400 + 4q: stalled decodes of the queue
0x480   QFPFAIL[q]     RO     0          at 0x480 + 4q: failed first passes of the queue
0x500   QREBUILT[q]    RO     0          at 0x500 + 4q: jobs of the queue ended REBUILT
0x580   QRBFAIL[q]     RO     0          at 0x580 + 4q: jobs ended REBUILD_MEMBER or
                                         REBUILD_CRC
======= ============== ====== ========== ==========================================

QCFG resets to weight 1, reservation 0 and cap 32. A weight of 0, a cap
above 32 or a reservation above 32 is out of range, as is a QUANTUM of 0,
because a queue in debt would then gain no credit. The counters of a queue
wrap at 2^32. DONE counts its completions, FAIL those with a status other
than OK and REBUILT, ITERS
adds the iters field of every record and RETRIES adds decodes - 1 for every
record with decodes of 1 or more. QSTALL adds the stalls field of every
record, in the same cycle as the other counters of the record. QFPFAIL adds
1 for every record with fp_ran set and fp_decoded clear, in the same cycle.
QREBUILT adds 1 for every record of status REBUILT and QRBFAIL for every
record of status REBUILD_MEMBER or REBUILD_CRC, in the same cycle. The
counters take a record in the cycle RING_PROD advances past it, after the
record's B response. REBUILD_WDOG (REBUILD_WATCHDOG in section 5.10)
written with 0 is out of range.

STATUS.DISABLED is set when CTRL.ENABLE is clear, no slot is in use and no
completion is waiting. Clearing ENABLE stops the intake and admission only.
Jobs in flight finish and write their completions. Sense data is dropped and
the code table may be written only while DISABLED is set. RING_BASE_LO,
RING_BASE_HI and RING_SIZE may be written only while DISABLED is set, and a
write to any of them clears RING_PROD and RING_CONS. Setting ENABLE while
RING_SIZE is 0 is out of range, as is a RING_CONS value at or above the ring
size.

IRQ_STATUS.COMPLETION is set when COUNT records (COUNT 0 acts as 1) have been
written since the cause was last raised, or when TIMER is not zero and TIMER
cycles have passed since the first of them. Software must keep COUNT within
the ring's capacity of 2^RING_SIZE - 1 records or set TIMER, because with
TIMER 0 and a larger COUNT, COMPLETION is never raised once the ring is full.
A cause raised in the cycle in which software clears it stays set. ERROR is
set by every logged event, ABORT_DONE by every ABORT_DONE bit and FATAL by a
logged PTR_FATAL event. FATAL stops intake and admission until reset, as a
cleared ENABLE does, and CTRL still reads back as written. irq is 1 while a
bit is set in both IRQ_STATUS and IRQ_ENABLE.

7.3 Event log
-------------

The event log holds 16 entries. When it is full a new event is counted in
ERR_COUNT but not logged. Events that reach the log in one cycle are logged
in unit order and all of them are counted. The codes are listed below.

====== ==================== ==================================================
Code   Name                 Event
====== ==================== ==================================================
1      FSM_ILLEGAL          a control FSM left its legal encodings
2      PTR_REPAIRED         a FIFO pointer copy was repaired
3      PTR_FATAL            FIFO pointer copies could not be reconciled
4      SENSE_STALE          a sense packet for no current read was dropped
5      SENSE_DUPLICATE      a repeated strobe was dropped
6      SENSE_MALFORMED      a sense packet was not 148 beats
7      BUF_PARITY           a codeword-buffer row failed its parity check
8      DMA_ERROR            a data burst got an error response
9      WATCHDOG             a job's watchdog expired
10     READ_LOST            a slot was quarantined with a read outstanding
11     RING_WRITE_ERR       a completion record got an error response
12     FP_UNUSABLE          a first-pass job met a code table it cannot use
====== ==================== ==================================================

The units are 0 registers, 1 intake, 2 scheduler, 3 retry sequencer,
4 assembler, 5 codeword buffer, 6 engine 0, 7 engine 1, 8 output and 9
first-pass engine, which logs FP_UNUSABLE. The
assembler logs the SENSE events, the codeword buffer BUF_PARITY, the retry
sequencer WATCHDOG and READ_LOST, and the output DMA_ERROR and
RING_WRITE_ERR. FSM_ILLEGAL and the pointer events name the unit that holds
the FSM or the FIFO. Events of the intake carry the queue in the SLOT field.

A SENSE event occurs at the last beat of its packet, and its entry appears
in ERRLOG about 7 cycles later. DMA_ERROR is logged once for a job, with its
slot, when every data burst of the job has its response, and appears 6
cycles after the last of those B responses. RING_WRITE_ERR carries the job's
slot, or 0 for the record of a rejected descriptor, and appears 6 cycles
after the record's B response. WATCHDOG is logged at every expiry, also for
a job whose data write has begun and which completes with its own status,
and appears 4 cycles after the expiry. Events of one unit that occur
together are sent to the log one a cycle, and each is delayed by one cycle
for every event sent ahead of it.

7.4 Table windows
-----------------

The tables are written through the windows below. The banked tables have two
banks. A window write goes to the inactive bank, the one ACTIVE_BANK does not
name, and is refused while BANK_USE shows a job holding that bank. A write of
1 to COMMIT flips ACTIVE_BANK in the cycle of the write, and every later
admission latches the new bank. The code table has one bank and is written
only while STATUS.DISABLED is set. Table contents are not reset.

====== ============ ======== =========================================================
Offset Window       Banked   Entry
====== ============ ======== =========================================================
0x1000 LLR          yes      0x1000 + 4(8t + b): [4:0] channel value of bin b in table t
0x1400 PROFILE      yes      0x1400 + 16p + 4w: w = 0 [5:0] cap 1 to 32,
                             [11:8] stall window W, [23:16] stall margin M,
                             w = 1, 2, 3 [12:0] t1, t2, t3
0x1500 FP_PROFILE   yes      0x1500 + 32p + 4w: w = 0 [5:0] first-pass cap 1 to 32,
                             w = 1 to 4 [4k+2:4k] -theta of iteration 8(w - 1) + k + 1,
                             0 to 5, for k from 0 to 7, w = 5 to 7 unmapped
0x1800 RETRY        yes      0x1800 + 4(16 ptype + s): [7:0] offset, [9:8] strobe code,
                             [13:10] step, [15:14] llr_class, [16] nbr,
                             [18:17] nptype, [19] tsel, [23:20] llr_table
0x1900 RETRY_LEN    yes      0x1900 + 4 ptype: [4:0] stages, 1 to 16
0x1A00 NEIGHBOR     yes      0x1A00 + 4(4 ptype + nptype): [12:0] signed page delta,
                             [23:16] signed neighbor offset, [24] nbit
0x1B00 STRIPE       yes      0x1B00 + 4(16m + e): entry e of map m, [3:0] channel,
                             [7:4] die, [8] parity, [9] valid
0x2000 SCHED        yes      0x2000 + 4(128p + 4(i - 1) + b): [6:2] k 1 to 16,
                             [1:0] offset
0x4000 CODE_PAIR    no       0x4000 + 4n, n from 0 to 319: the pair of section 3.6,
                             a present column index above 73 is out of range
0x4800 CODE_LAYER   no       0x4800 + 4l: [4:0] pairs in layer l, 1 to 20
====== ============ ======== =========================================================

RETRY_LEN resets to 1 in both banks. Other table contents start unknown and
must be written before the block is enabled. A NEIGHBOR entry is read only
by neighbor stages, and a STRIPE entry only by jobs with rebuild set, so
software that uses neither need not write those windows.

A RETRY write whose entry would have nbr set and a strobe code above 1 is out
of range. It is answered with SLVERR and leaves the entry unchanged. An entry
written with bits 23:16 zero is a plain stage with the table of release 1.2.

8 Reset
=======

rst_n is asserted asynchronously and released through a two-flop
synchronizer, so the block leaves reset on the second rising edge of clk after
rst_n rises. While in reset every ready and valid output is low and no port
accepts a transfer. Reset clears all control state, the queues, the ring
indices and the registers to their reset values, leaves the block disabled
and leaves RAM contents, the tables included, unknown.

From the first cycle after the block leaves reset, s_axil accepts a read or
a write and s_axis_sense accepts beats, which are dropped because the block is
disabled. s_axis_desc accepts from the first cycle in which CTRL.ENABLE is
set, at the latest in the cycle after the B handshake of the write that sets
it, so no descriptor can be accepted before the completion ring has been
programmed. Sense data from reads issued before a reset is dropped, and
software flushes the channels before it enables the block again.

rst_n is the reset of the s_axil and m_axi interfaces, and AXI4 gives both
sides of an interface one reset. The interconnect on both ports must
therefore be reset with the block, because a B response or the rest of a
burst left over from before the reset would otherwise hang the write master
or move data of the next job.

9 Requests that meet
====================

The outcome of requests that meet on one resource is listed below.

======================================== =============================================
Requests                                 Outcome
======================================== =============================================
completions of different jobs            written in the order the jobs end
COMMIT and an admission in one cycle     the admission latches the bank before the flip
window write to a bank jobs hold         SLVERR, no effect
abort and a job whose data write has     the job completes with its own status
begun (section 5.8)
descriptor for a full or disabled queue  completed at once, nothing queued
two packets of one strobe in a stage     the first counts and merges, the second is
                                         dropped without counting
sense packet and its slot's next stage   the packet is classified against the new
start in one cycle                       stage
RING_CONS write while a record waits     the record's write address is offered
                                         within three cycles of the write's
                                         handshake
clearing ENABLE with jobs in flight      the jobs finish, DISABLED sets afterwards
read and write of one register           the read returns the old value
ENABLE set after a code-table write      the first-pass view is built before any
                                         first-pass dispatch
ENABLE set with no code-table write      the view stays as it was
since the last view
first-pass load and a strobe merge or    the load waits, the merge and the min-sum
min-sum load on one buffer bank          load go first
accumulator freed with jobs of several   granted by round robin over queues, then
queues waiting                           over the queue's slots (section 5.10)
a walk failing in the cycle the          the job waits and may be passed over once
accumulator is freed                     by a waiter of another queue
abort and a rebuilt write that began     the job completes REBUILT or DMA_ERROR
COMMIT while a rebuild runs              the job and its members keep the bank
                                         latched at admission
======================================== =============================================

10 Control-path protection
==========================

10.1 Control FSMs
-----------------

Every control FSM uses a one-hot encoding and flags any other value. The flag
logs FSM_ILLEGAL with the unit and the slot of the job in hand, and recovers
the job in hand from its checkpoint. The intake names the queue of an open
peek (0 without one), the stage issue with no slot in hand names the last
slot it issued, an engine with no job in its active bank names the slot of
its last active job (any slot before its first job), the codeword buffer
names the slot of the lane's last read, and the scheduler names slot 0. The
checkpoint is kept in registers apart from the state register, so the
recovery does not depend on the lost state. A job in hand is never run on two engines at once, never
completes twice and is never given a new stage while another unit holds it.
No other job is changed.

A fault on a job is its first or its second. The first restarts the job's
stage with a new epoch, re-queues it or lets it finish as listed below. The
second ends the job with CTRL_FAULT once no other unit holds it. A job that
another unit holds is first stopped as under a queue abort, so a job whose
data write has begun completes with its own status.

The recovery of each FSM is listed below.

========= ================ ============================== ================================================
Unit      FSM              Job in hand                    Recovery
========= ================ ============================== ================================================
Intake    peek             the head peeked and not yet    the read is replayed and the head delivered
                           delivered                      once, otherwise idle
Scheduler admission        the head peeked and not yet    idle, the head stays queued and is peeked
                           admitted                       again; an admission commits in one cycle
Retry     stage issue      the slot whose reads go out    idle; the reads not sent are given back and
                                                          the slot restarts its stage
Retry     slot phase,      the slot's job, held by no     the expectation is cleared and the stage
          starting to      other unit                     restarts once the stage's reads have returned
          queued
Retry     slot phase,      the slot's job, on a ready     the job is stopped through the scheduler and
          ready or         list, on its way to an engine, the engines; a drop or an aborted decode
          decoding         loaded or decoding             restarts the stage, a decode that ran is taken
                                                          as usual
Retry     slot phase,      the slot's job, whose data     the verdict is awaited and taken as usual
          verdict          write runs in the output
Retry     slot phase,      none                           free slots go idle and ended jobs stay ended
          idle or ended
Output    staging buffer   the decoded codeword in the    the state is rebuilt from the buffer's fill,
                           buffer                         check and drain checkpoints
Output    record           the record taken from the      held or in flight as its checkpoint shows,
                           retry sequencer or the intake  otherwise a settle wait, then idle
Output    burst issue      the data write in hand         resumes at its next burst
Buffer    engine lane hold none; the lane's reads wait in the bank last waited for stays held in the fault's
                           its queue apart from the state cycle, then the lane is active while a read waits
                                                          at its head and idle otherwise
Engine    unload           the job being unloaded         carries on from its column count when that count
                                                          and its FIFO are in range, otherwise the output
                                                          drops what it staged and the unload restarts
                                                          from column 0, so the data is written once
Registers write channel    the write whose address or     rebuilt from the held address, data and response
                           data was taken                 flags; the write runs once with its own response
Registers read channel     the read whose address was     rebuilt; the read runs once (an ERRLOG read
                           taken                          removes one entry) with its own data
Registers table write      the bus write of a window      sent in the illegal cycle from the held load flag
                           write
Registers commit           the commit pulse               sent in the illegal cycle from the held flip flag
First     decode           the job in the decoding bank   the decode pipeline drains and the job goes back
pass                                                      to the head of its first-pass ready list; the
                                                          job loaded in the other bank stays loaded
First     load             the job being loaded           the load restarts from column 0
pass
First     unload           the job being unloaded         the output drops what it staged from the engine
pass                                                      and the unload restarts from column 0
First     column view      none                           the view is built again
pass
Retry     rebuild state    the job that owns the          the owner restarts its rebuild from its first
                           accumulator, or a job waiting  member (section 5.10); a waiting job waits
                           for it                         again
Output    accumulator      the owner's rebuild            the output drops the owner's partial result
          owner and XOR                                   and the owner restarts its rebuild from its
          pass                                            first member
========= ================ ============================== ================================================

The slot keeps, apart from its phase, whether the scheduler and engines hold
its job (from the ready message to the decode result or the drop) and
whether the output holds it (from a converged result to its verdict). The
assembler and the engines report a fault on the job in hand with its sense
or decode result, and the retry sequencer then restarts or re-queues the job
as for its own faults.

The register block holds no job, and its FSM_ILLEGAL names unit 0 and slot
0. A transfer in hand is completed, not answered SLVERR, because its effect
may already have taken place and SLVERR means no effect.

A fault of the assembler's packet state is logged with the slot of the last
packet that started. A fault between packets changes no job. A fault inside a
packet of its slot's current stage leaves that stage, which is reissued if it
still waits for reads. The beats of the packet that follow the fault are
classified as a packet of their own by the table of section 5.3, except that a
packet which had already counted still counts once and is logged STALE at its
end.

10.2 Queue pointers and buffer parity
-------------------------------------

Queue FIFOs keep each pointer twice with an occupancy count. A copy that
disagrees with the other copy and the count is repaired and PTR_REPAIRED is
logged. A disagreement that the count cannot settle is fatal. A
codeword-buffer parity error reissues the stage's reads once, and a second
one ends the job with BUF_PARITY. No other job is changed by any of these
events.
