==========================================
Lashio-LDPC Common Cells
==========================================

1 Cells
=======

Every unit builds its memories, queues, reset and state checks from the cells
in rtl/common. They are listed below. None of them imports lsh_pkg, so each
can be reused at any size.

================= ==========================================================
Module            Function
================= ==========================================================
lsh_ram_1rw       single-port RAM on flops or fakeram7 macros
lsh_ram_1r1w      one-read one-write RAM on flops or fakeregfile macros
lsh_dup_ptrs      duplicated FIFO pointers with occupancy count and repair
lsh_fifo_dup      first-word fall-through FIFO on lsh_dup_ptrs and lsh_ram_1r1w
lsh_reset_sync    two-flop reset synchronizer
lsh_fsm_check     flags a state register that is not one-hot
================= ==========================================================

2 RAM wrappers
==============

2.1 Ports
---------

The ports of the two wrappers are listed below. ADDR_W is
$clog2(DEPTH), and at least 1.

=========== ===== ======= =========================================================
Port        Dir   Width   Description
=========== ===== ======= =========================================================
clk         in    1       clock
en          in    1       lsh_ram_1rw access, a write when we is set
we          in    1       lsh_ram_1rw write enable
addr        in    ADDR_W  lsh_ram_1rw address
wdata       in    WIDTH   write data
rdata       out   WIDTH   read data
ren         in    1       lsh_ram_1r1w read enable
raddr       in    ADDR_W  lsh_ram_1r1w read address
wen         in    1       lsh_ram_1r1w write enable
waddr       in    ADDR_W  lsh_ram_1r1w write address
=========== ===== ======= =========================================================

2.2 Operation
-------------

A read returns its word on rdata in the cycle after the read enable, and
rdata then holds that word until the next read, writes included. In
lsh_ram_1r1w a read of the address written in the same cycle returns the old
word. The wrappers have no reset, and their contents and rdata are unknown
until written and read. An address at or above DEPTH is illegal.

2.3 Tiling
----------

An array of DEPTH x WIDTH bits up to 4,096 bits is built from flops. A larger
array is a grid of one kind of macro, ceil(DEPTH/D) rows by ceil(WIDTH/W)
columns for a macro of D words of W bits. The kind is chosen at elaboration
as the candidate whose grid covers the array in the least area, counting each
macro with a 2 um placement halo on every side. A tie goes to the kind with
fewer tiles. lsh_ram_1rw chooses among fakeram7 macros and lsh_ram_1r1w among
fakeregfile macros.

In lsh_ram_1r1w a kind is a candidate only when the array fills at least half
the depth of its rows of tiles, that is when 2 DEPTH >= D ceil(DEPTH/D). An
array for which no kind qualifies stops elaboration with an error. The
fakeregfile candidates are listed below, with their size and their footprint
with the halo.

=================== ===== ===== ================ ==================
Macro               Words Bits  Size (um)        Footprint (um^2)
=================== ===== ===== ================ ==================
fakeregfile_128x64  128   64    8.36 x 33.60     464.74
fakeregfile_64x64   64    64    8.36 x 28.00     395.52
fakeregfile_32x46   32    46    6.08 x 16.80     209.66
=================== ===== ===== ================ ==================

With these footprints an array above 4,096 bits takes fakeregfile_32x46 when
it holds 16 to 32 words, fakeregfile_64x64 when it holds 33 to 64 words and
fakeregfile_128x64 when it is deeper, whatever its width. The two smaller
kinds are therefore only ever used as one row of tiles.

The lsh_ram_1r1w arrays of the block larger than 4,096 bits and their tiling
are listed below, per instance. Each engine has four APP sets, and the block
has two engines. Every other lsh_ram_1r1w array is built from flops.

================================ ============ ================== ===== ======
Array                            Words x bits Macro              Tiles Depth
================================ ============ ================== ===== ======
engine APP set (each of four)    74 x 2,048   fakeregfile_128x64 32    58%
engine check records             128 x 672    fakeregfile_128x64 11    100%
engine Q signs                   320 x 512    fakeregfile_128x64 24    83%
engine Q FIFO                    40 x 4,645   fakeregfile_64x64  73    63%
engine code table                320 x 32     fakeregfile_128x64 3     83%
engine schedule table            2,048 x 7    fakeregfile_128x64 16    100%
output staging                   264 x 256    fakeregfile_128x64 12    69%
output rebuild accumulator       132 x 288    fakeregfile_128x64 10    52%
================================ ============ ================== ===== ======

The fakeram7 candidates of lsh_ram_1rw and their footprints, halo included,
are listed below.

================== ========= ==================
Macro              Words     Footprint (um^2)
================== ========= ==================
fakeram7_256x256   256       3,278.00
fakeram7_2048x39   2,048     4,150.70
fakeram7_256x32    256       568.56
fakeram7_256x34    256       594.78
fakeram7_128x64    128       530.43
fakeram7_64x21     64        144.55
fakeram7_64x25     64        171.10
fakeram7_64x28     64        186.30
================== ========= ==================

fakeram7_64x256 is not a candidate, because 64 x 21 tiles cover any width at
that depth in less area.

The high address bits select the row of tiles and are registered with the read
to steer the read data. The last column of tiles takes zero padding in its
unused bits. The read data of a macro is assumed to hold while the macro is
not read, as in the simulation models in rtl/macros, which synthesis
treats as black boxes.

3 FIFO with duplicated pointers
===============================

3.1 Ports
---------

The ports of lsh_fifo_dup are listed below. CNT_W is $clog2(DEPTH + 1).

============== ===== ======= ======================================================
Port           Dir   Width   Description
============== ===== ======= ======================================================
clk            in    1       clock
rst_n          in    1       asynchronous reset, active low
push_valid     in    1       an entry is offered
push_ready     out   1       not full
push_data      in    WIDTH   entry
pop_valid      out   1       not empty, pop_data holds the head
pop_ready      in    1       the head is taken
pop_data       out   WIDTH   head of the FIFO
count          out   CNT_W   entries held
ptr_repaired   out   1       pulse: a pointer or count copy was rewritten
ptr_fatal      out   1       pulse: the copies could not be reconciled
============== ===== ======= ======================================================

lsh_dup_ptrs has clk, rst_n, count, ptr_repaired and ptr_fatal as above, and
the ports below. Its owner must never push when full or pop when empty.

============== ===== ======= ======================================================
Port           Dir   Width   Description
============== ===== ======= ======================================================
push           in    1       one entry written at wr_ptr
pop            in    1       the entry at rd_ptr removed
wr_ptr         out   ADDR_W  address of the next write
rd_ptr         out   ADDR_W  address of the head
empty          out   1       count is zero, or a fatal cycle
full           out   1       count is DEPTH, or a fatal cycle
============== ===== ======= ======================================================

3.2 Operation
-------------

The FIFO holds DEPTH entries, DEPTH being 2 or more, and need not be a power
of two. push_ready and pop_valid come from registers through the pointer
vote, never from push_valid or pop_ready, so a push and a pop can complete in
every cycle. An entry pushed into an empty FIFO is at the head in the next
cycle. While rst_n is low the FIFO is held empty, and it accepts a push in
the first cycle after reset. The RAM is read only when the head moves. A push into the address of
the next head is taken from a bypass register, because the RAM would return
the old word.

Each pointer counts over two laps of the array (0 to 2 DEPTH - 1), and the
RAM address is the pointer modulo DEPTH. The distance from the read pointer
to the write pointer, modulo 2 DEPTH, then equals the count for every fill
level, full and empty included. The write pointer is kept in wr_ptr_copy_a_q
and wr_ptr_copy_b_q, the read pointer in rd_ptr_copy_a_q and rd_ptr_copy_b_q,
and the count in count_q. All five are written together, and each carries a
keep attribute so that synthesis does not merge the copies.

3.3 Repair rule
---------------

A write pointer w, a read pointer r and a count c fit when both pointers are
below 2 DEPTH, c is at most DEPTH, and (w - r) modulo 2 DEPTH equals c. In
every cycle the four pairings of the copies are tested against count_q, and
the outcome is taken from the table below. Outputs and the next state use
the kept values in the same cycle, so a transfer in a repair cycle is served
correctly.

=========================================== ==========================================
State of the copies                         Outcome
=========================================== ==========================================
both pairs agree and fit the count          no action
one pair split, one copy of it fits         that copy kept, the other rewritten,
                                            ptr_repaired
both pairs split, exactly one pairing fits  that pairing kept, ptr_repaired
both pairs split, two pairings fit          ptr_fatal
both pairs agree, count does not fit,       count rewritten to the distance,
distance at most DEPTH                      ptr_repaired
anything else                               ptr_fatal
=========================================== ==========================================

A single corrupted copy or a corrupted count is therefore always repaired
without loss. Both copies of one pointer corrupted together with the count
are fatal, unless one of the corrupted copies happens to fit the corrupted
count, in which case it is kept as if it were correct.

In a fatal cycle ptr_fatal is set, push_ready and pop_valid are low, and the
FIFO is emptied at the next edge with every copy and the count cleared. The
entries it held are lost, and ptr_fatal does not repeat.

4 Reset synchronizer
====================

lsh_reset_sync clears its output as soon as rst_n_in falls and sets it on the
second rising edge of clk after rst_n_in rises. A low pulse shorter than a
cycle still gives a full reset.

5 FSM state checker
===================

lsh_fsm_check drives illegal, combinationally, whenever state has no bit or
more than one bit set.

6 Assertions
============

The checker modules are bound to every instance of the cells by
dv/common/lsh_common_bind.sv, which verification file lists take from
dv/common/common_checkers.f. Their properties are listed below.

====================== =======================================================
Checker                Properties
====================== =======================================================
lsh_ram_1rw_checker    known write enable and address on every access, address
                       below DEPTH, known write data
lsh_ram_1r1w_checker   known addresses on every read and write, addresses below
                       DEPTH, known write data
lsh_dup_ptrs_checker   no push when full, no pop when empty, count at most
                       DEPTH, addresses below DEPTH, empty and full follow the
                       count, copies agree after a repair, empty after a fatal
                       cycle, no transfer in a fatal cycle
lsh_fifo_dup_checker   known handshakes, no push when full, no pop when empty,
                       pop side held until taken, push_ready held until a push,
                       count moves only by transfers, pop_valid follows the
                       count, known head data
====================== =======================================================

7 Tests
=======

The unit tests of the cells are listed below. Each runs in both simulators
with its assertions bound.

=============== ==============================================================
Test            Content
=============== ==============================================================
fifo_dup        FIFOs of 16 x 32 and 12 x 8 bits on flops and 256 x 40 bits on
                regfile tiles, random traffic with every mix of push and pop
                rates against a reference queue. Every 40 cycles one copy of a
                pointer, one copy of each pointer or the count is changed by
                one bit, two bits or a random value, and a ptr_repaired pulse
                is required in that cycle only. The run ends with both write
                copies split and the count wrong, which must give ptr_fatal
                and an empty FIFO, followed by more traffic. The 12-entry FIFO
                also takes a copy set to 2 DEPTH while its pointer is zero. A
                reset in mid-traffic is followed by a push in the first cycle
                after it. Seeds 1, 2 and 3.
ram_tiling      nine lsh_ram_1rw shapes, one on flops and one for each macro
                kind with partly used rows or columns, and eight lsh_ram_1r1w
                shapes: 32 x 64 on flops, 300 x 100 and 74 x 2,048 on
                128 x 64 tiles, 20 x 300 and 16 x 260 on 32 x 46 tiles (the
                second at exactly half the tile depth), and 50 x 200, 64 x 100
                and 33 x 150 on 64 x 64 tiles (the last two where 128 x 64
                tiles or two rows of 32 x 46 tiles also qualify). The shapes
                on 32 x 46 and 64 x 64 tiles all have a partly used last
                column. Each shape checks the kind the wrapper chose, and the grid for
                lsh_ram_1r1w, and runs random reads and writes against a
                reference array, with held read data and same-address read and
                write. Seeds 1 and 2.
common_cells    lsh_fsm_check over every 5-bit state, lsh_reset_sync release,
                assertion between edges and a short pulse.
=============== ==============================================================

8 Results
=========

The results of the unit tests are listed below. Every test printed the same
counts in both simulators for the same seed.

================= ========= ==========
Test              Simulator Result
================= ========= ==========
fifo_dup          both      pass
fifo_dup_seed2    both      pass
fifo_dup_seed3    both      pass
ram_tiling        both      pass
ram_tiling_seed2  both      pass
common_cells      both      pass
================= ========= ==========

The cells pass lint and the elaboration checks for latches, loops and
undriven nets. lsh_dup_ptrs at a depth of 16 was synthesized alone and keeps
all 25 of its registers, with the clock met. The cells have not been placed
and routed on their own. The proofs of lsh_fifo_dup and lsh_dup_ptrs are
listed in the verification document, section 3.
