==========================================
Lashio-LDPC Microarchitecture
==========================================

1 Overview
==========

The block is split into the units below. Each unit is one or more modules
under rtl/, and each has a checker module with its concurrent assertions,
bound from the verification build. Lane count, slot count, queue count and
queue depth are package parameters, so formal proofs and reduced-size layouts
use the same RTL.

============== ===================== ===========================================================
Unit           Top module            Function
============== ===================== ===========================================================
Registers      lsh_regs              AXI4-Lite slave, banked table windows, counters, event log
Intake         lsh_intake            descriptor checks, 32 queues in one SRAM, ring indices, coalescing
Scheduler      lsh_sched             free slots, admission, ready lists, engine dispatch
Retry          lsh_retry             job table, stage walk, read commands, job end, slot release, rebuild
Assembler      lsh_assembler         sense packets, epoch check, bin accumulation
Codeword buf   lsh_cwbuf             32 slots in four column-interleaved banks with parity
Engine         lsh_engine            lsh_llrmap, lsh_dec_ctrl and lsh_dec_datapath of one engine
First pass     lsh_bf                column view, hard-decision banks, bit-flipping decode, unload
Output         lsh_output            unload staging, CRC-32C, AXI4 write master, records, rebuild
Top            lsh_top               the ports and the wiring
============== ===================== ===========================================================

Common cells sit in rtl/common: the package lsh_pkg, the RAM wrappers
lsh_ram_1rw and lsh_ram_1r1w over the ASAP7 fakeram and fakeregfile macros,
the duplicated-pointer FIFO lsh_fifo_dup, the reset synchronizer
lsh_reset_sync and the FSM checker lsh_fsm_check.

2 Conventions
=============

Signals between units are named source_destination_meaning, with the unit
names regs, intake, sched, retry, assembler, cwbuf, engine, bf (the
first-pass engine) and output. A
transfer with backpressure uses a valid and ready pair and moves when both
are high. A transfer without ready is a pulse that the receiver takes in
that cycle. Payloads are the packed structs of lsh_pkg. Two-engine signals
are unpacked arrays indexed by engine.

Every module resets with rst_n from lsh_reset_sync in lsh_top. RAM read
data appears one cycle after the read enable. The RAM wrappers keep an array
of up to 4,096 bits in flops and build a larger one from the macro that covers
it in the least area. lsh_ram_1rw stops elaboration with an error when such an
array would fill less than half the depth of its tiles.

3 Unit connections
==================

3.1 Registers
-------------

lsh_regs decodes s_axil and holds the control registers. Table writes leave
on one broadcast bus, taken by every receiver in the cycle it is valid. A
STRIPE write goes out with table TBL_STRIPE, the inactive bank, index
16m + e for entry e of map m and the entry in data bits 9:0, in the layout
of the window. The retry sequencer keeps both banks of the four maps in
flops. The signals of the register block are listed below.

============================== ===== ============================ =======================================
Signal                         Dir   Type                         Meaning
============================== ===== ============================ =======================================
regs_all_tbl_wr_valid          out   logic                        table write
regs_all_tbl_wr                out   lsh_tbl_wr_t                 table, bank, index, data
regs_all_enable                out   logic                        CTRL.ENABLE
regs_all_disabled              out   logic                        STATUS.DISABLED
regs_all_active_bank           out   logic                        ACTIVE_BANK
regs_sched_queue_enable        out   [NUM_QUEUES-1:0]             QUEUE_ENABLE
regs_sched_qcfg                out   lsh_qcfg_t [NUM_QUEUES]      QCFG
regs_sched_quantum             out   [15:0]                       QUANTUM
regs_retry_watchdog            out   [31:0]                       WATCHDOG
regs_retry_rebuild_watchdog    out   [31:0]                       REBUILD_WDOG, never 0
regs_intake_ring_base          out   [ADDR_W-1:0]                 RING_BASE
regs_intake_ring_size          out   [3:0]                        RING_SIZE
regs_intake_ring_cons          out   [15:0]                       RING_CONS
regs_intake_ring_clear         out   logic                        pulse: RING_BASE or RING_SIZE written
regs_intake_coalesce           out   [31:0]                       IRQ_COALESCE
intake_regs_ring_prod          in    [15:0]                       RING_PROD
intake_regs_irq_completion     in    logic                        pulse: set IRQ_STATUS.COMPLETION
intake_regs_busy               in    logic                        a rejected descriptor awaits its record
sched_regs_slots_used          in    [SLOT_CNT_W-1:0]             slots allocated
retry_regs_bank_use            in    [SLOT_CNT_W-1:0] [2]         jobs holding each bank
output_regs_busy               in    logic                        a record is waiting or in flight
output_regs_count_valid        in    logic                        a record was written
output_regs_count              in    lsh_count_t                  queue, iterations, decodes, outcome bits
regs_sched_abort_set           out   [NUM_QUEUES-1:0]             pulse: QUEUE_ABORT bit written
sched_regs_abort_done          in    [NUM_QUEUES-1:0]             pulse: abort of the queue finished
regs_retry_commit              out   logic                        pulse: ACTIVE_BANK flipped
regs_intake_queue_enable       out   [NUM_QUEUES-1:0]             QUEUE_ENABLE less queues under abort
<unit>_regs_event_valid        in    logic                        one per unit, an array for the engines
<unit>_regs_event              in    lsh_event_t                  unit, slot, code
============================== ===== ============================ =======================================

3.2 Intake
----------

lsh_intake checks descriptors and keeps the 32 queues. The scheduler peeks
at the head of one queue and commits the pop in a later cycle. The head of a
queue changes only by that pop. A queued descriptor keeps every field, so
the rebuild bit and the stripe map reach the retry sequencer in the
admitted descriptor. The signals of the intake are listed below.

============================== ===== ===================== =====================================
Signal                         Dir   Type                  Meaning
============================== ===== ===================== =====================================
intake_sched_nonempty          out   [NUM_QUEUES-1:0]      queue holds a descriptor
sched_intake_peek_valid        in    logic                 read the head of a queue
sched_intake_peek_queue        in    [QUEUE_W-1:0]
intake_sched_peek_ready        out   logic
intake_sched_head_valid        out   logic                 pulse: head of the peeked queue
intake_sched_head              out   lsh_desc_t
sched_intake_pop               in    logic                 pulse: pop the peeked queue
intake_output_reject_valid     out   logic                 immediate completion
intake_output_reject_ready     in    logic
intake_output_reject           out   lsh_reject_t
intake_output_ring_addr        out   [ADDR_W-1:0]          address of the next record
intake_output_ring_phase       out   logic                 phase of the next record
intake_output_ring_space       out   logic                 the ring is not full
output_intake_ring_advance     in    logic                 pulse: record written, advance
============================== ===== ===================== =====================================

3.3 Scheduler
-------------

lsh_sched owns the free slots. Admission pops the descriptor and the slot and
sends the job-table write in one cycle. Ready jobs wait on per-queue lists
until an engine takes them. A ready message with first_pass set goes to the
queue's first-pass list instead, which lsh_bf serves.

============================== ===== =========================== =======================================
Signal                         Dir   Type                        Meaning
============================== ===== =========================== =======================================
sched_retry_admit_valid        out   logic                       pulse: job admitted
sched_retry_admit              out   lsh_admit_t                 slot, bank, descriptor
retry_sched_ready_valid        in    logic                       pulse: job ready for decode
retry_sched_ready              in    lsh_job_ctx_t
retry_sched_release_valid      in    logic                       pulse: slot free
retry_sched_release_slot       in    [SLOT_W-1:0]
sched_engine_dispatch_valid    out   logic [NUM_ENGINES]         job into the engine's idle bank
engine_sched_dispatch_ready    in    logic [NUM_ENGINES]
sched_engine_dispatch          out   lsh_job_ctx_t [NUM_ENGINES]
engine_sched_start_valid       in    logic [NUM_ENGINES]         pulse: decode started
engine_sched_end_valid         in    logic [NUM_ENGINES]         pulse: decode ended
engine_sched_end_cycles        in    [CYCLE_W-1:0] [NUM_ENGINES]
sched_retry_admit_abort        out   logic                       with admit: end the job ABORTED at once
sched_retry_abort              out   [NUM_QUEUES-1:0]            queues under abort
retry_sched_stop_valid         in    logic                       pulse: stop the job on a ready list
retry_sched_stop_slot          in    [SLOT_W-1:0]
sched_retry_drop_valid         out   logic                       pulse: stopped ready entry removed
sched_retry_drop_slot          out   [SLOT_W-1:0]
sched_bf_dispatch_valid        out   logic                       first-pass job into a free bank of lsh_bf
bf_sched_dispatch_ready        in    logic
sched_bf_dispatch              out   lsh_job_ctx_t
sched_bf_dispatch_stop         out   logic                       with the dispatch: the job was stopped on its way
bf_sched_start_valid           in    logic                       pulse: first-pass decode started
bf_sched_end_valid             in    logic                       pulse: job left lsh_bf
bf_sched_end_cycles            in    [CYCLE_W-1:0]               cycles from decode start to end, 0 if none
bf_sched_end_jid               in    lsh_jid_t                   {epoch, slot} of the job that left
============================== ===== =========================== =======================================

Dispatch is weighted deficit round robin. A dispatch charges the queue
cap x ITER_CYCLES + FILL_CYCLES engine cycles (parameters of lsh_sched, 896
and 128). The unused part, or the whole charge on a revoke, is refunded
from a register in the cycle after engine_sched_end, so that no engine
output reaches a deficit in its own cycle. While a refund lands on a
backlogged queue in debt, the pick and the top-up wait one cycle, and a
refund to a queue that was empty at the end is dropped as it would have
been at the end. ITER_CYCLES
assumes that every layer waits for all writes of the layer before it, so the
charge is never less than a real capped decode. The scheduler keeps its own
copy of the profile caps from the table bus. A top-up raises a queue in debt
with no ready job by its own credit up to zero, and top-ups go on while no
queue has a ready job. A queue decoding on one
engine is not loaded behind another queue's decode on the other, unless its
weight is larger than the weight kept with that decode. Such a job is marked
as loaded across by a flag per engine, set at the push from registers only.
At a decode end the loaded job is revoked when it follows a decode of its own
queue or was loaded across, and another eligible queue, neither that of the
ending decode nor one with a job on the other engine, started its last
decode earlier. It returns to the head of its ready list. One revoke is in
flight at a time. The revoke check counts a refund still in its register.

The pick goes to the lowest free engine that an eligible queue may enter.
When an idle bank is open to a backlogged queue and every eligible queue is
barred from every idle bank, the barred queues do not hold back the top-up,
so the bank is filled once the queues that may enter it have credit. With no
idle bank, or none open to a backlogged queue, the top-up waits for every
eligible queue as before. The top-up credit is weight x QUANTUM shifted
right so that the largest weight's credit fits under the charge of the
longest profile. Only a queue barred from every idle bank can have credit
at a top-up, and its deficit stops at twice that charge. The shift comes from a
pipeline of five registers (the weights, the largest weight, its credit,
the shifts that fit and the smallest of them), and the shifted credit of
each queue is registered once more, so a new setting reaches the top-up
within six cycles.

First-pass jobs have their own lists, context RAM and deficits
(lsh_sched_fp and lsh_sched_fp_wdrr). A dispatch charges
fp_capped_decode(cap) of the job's FP_PROFILE cap, which the scheduler takes
from the table bus (a cap of 0 runs as 1, above 32 as 32). Its top-up
credit is the weight x QUANTUM register of the min-sum arbiter. The refund lands
from a register one cycle after bf_sched_end, and the top-up stops at the
charge of the longest first-pass profile of the active bank. There is no
revoke. A job that was sent to lsh_bf since its admission comes back only
after an engine fault or a parity error of its load, and returns to the head
of its list. The end pulse names its job, and the scheduler refunds the
charge of the held job with that {epoch, slot}, whichever of the two it is.
Stops mark first-pass entries as they do min-sum entries, and a first-pass
drop takes the drop message in a cycle that no min-sum drop uses. A stop
that names a first-pass job after its pop and up to its handshake with
lsh_bf is held with the dispatch and goes out as sched_bf_dispatch_stop.
lsh_bf then takes the job without loading it and hands it back as an
aborted result with zero cycles, as it does a stopped loaded job. The
first-pass pick has the depth of the min-sum pick without the engine choice.

3.4 Retry sequencer
-------------------

lsh_retry holds the job table and the slot epochs, drives m_axis_rcmd and
decides every stage outcome. Each slot keeps a 14-bit sense epoch, which
the read command's TID and the stage expectation carry. Its low three bits
are the epoch of the job identity {epoch, slot} that the other units see. A
slot is not picked for the stage that would begin the other half of its
epoch range until 17 ticks of a shared 2^16-cycle prescaler have passed
since it began the current half, which is always more than the 2^20 cycles
of the interface specification, section 5.3. It
releases a slot when the job has ended, the record is written, the engines
and the assembler have let it go and no read is outstanding. Each slot
records whether the scheduler and engines or the output hold its job. A slot
whose phase is upset while the scheduler or an engine holds the job enters
the recovery phase, sends a stop on the stop pulse and restarts the stage
only when the job is given back.

A job of opcode 2 runs stage F before its walk. Stage F takes the start
stage s0 and tracked offset t of the history-cache lookup, advances the
epoch and issues the hard read of s0 alone (strobe mask 0b0000001), at
sat8(o_s0 + t). Its ready message carries first_pass = 1, and its result
arrives on the first-pass engine's port, which takes a cycle only when no
min-sum engine offers a result. A converged first pass waits for the
verdict as a min-sum decode does. A verdict of OK or DMA ends the job with
fp_decoded set, and such a job leaves its history-cache entry as it was. A
CRC verdict or a result that did not converge starts the walk at s0 with a
new epoch and all the reads of s0. The first pass uses the phases of a
stage and a first_pass flag of the slot, so parity errors, faults, stops
and phase recovery act on it as on a stage and share the job's parity and
fault marks with the walk. The flag is held with two copies and read by
majority. A disagreement among the three is a dead phase, recovered as one
with the majority kept. A fault result sends the ready message again
with the same epoch, and every start of stage F has a new epoch, so the
scheduler can tell a re-queue from a new hand-out.

A neighbor stage keeps its victim reads as they are and adds one read of
the aggressor page at strobe 7. The NEIGHBOR table of both banks sits in
flops beside the stage issue. While the retry table is read, the aggressor
page of every neighbor page type is added and range-checked at 14 bits, so
the stage entry then only selects one of four registered results and the
issue keeps one command a cycle. A stage without an aggressor sends no
strobe 7 and passes the pair's neighbor bit to the assembler as
neighbor_preset. The LLR table of the stage is resolved at issue and kept
in the slot, so the job context carries a table index and the engines take
it as it is. After a neighbor-stage success the tracked offset compares the
folded bins one cycle after the result arrives.

A job with rebuild set whose walk fails keeps its slot and moves on through
the slot's rebuild state, a one-hot register beside the phase with the
states none, check, wait, setup, member and final. A slot whose map is
checked, that waits, that sets up a member or that has yet to send
RB_FINAL stays in PH_START, where the stage issue passes it over, so a stop
or a phase recovery finds it as it finds a job between stages. RB_FINAL
puts it in PH_VERDICT until the verdict. The failing walk clears the job's
own history-cache entry. The job's channel and die are then read from the
job table, on the port's third place after the ready path and the stage
issue, and sent with the slot's bank and map to the map check of
lsh_retry_stripe. A map that cannot be used ends the job BAD_STRIPE.
Otherwise the slot waits with its watchdog held, and lsh_retry_stripe
grants the accumulator to one waiting slot at a time.

lsh_retry_rebuild holds the one owner context: the owner's slot, the
members still to walk, whether N is even, the member in hand with its
channel, die and crc_adjust, the member walk's counted decodes and the
counts of the record. At the grant the owner sends RB_OWN, arms its
watchdog with REBUILD_WDOG and checks its map once more, which gives the
members and N, so no answer is kept for a waiting slot. Each member starts
by giving the slot's history-cache key the member's channel and die and
looking its entry up, and then walks the retry table with the slot's
phases, as the walk does. The key changes only after every update of the
slot under the old key, and a member starts only once the slot's last
lookup has been answered. The stage issue puts the member's channel and die
in place of the job word's, and holds the stage's first read until
RB_MEMBER with the stage's epoch has left. A member decode is counted in
the owner context and leaves the walk's decodes, stage and stalls as they
are, while its iteration count becomes the job's. A member verdict of OK
writes the member's entry and starts the next member, or sends RB_FINAL
with the job's dest once none is left. The owner's job end sends
RB_RELEASE, and the next grant waits until that command has left.

A fault pulse from the output, an accumulator parity error before the
final write began and a dead rebuild state of the owner restart the
rebuild from its first member once no other unit holds the job. The
restart takes the job's fault or parity allowance, and a job restarts at
most once, which keeps its member decodes within 2 x L x M. It arms
REBUILD_WDOG again and sends RB_OWN. A dead rebuild state of a waiting
slot sends it back to its map check. A fault pulse that names a final
write that began ends the job CTRL_FAULT.

The port table of the retry sequencer is given below.

============================== ===== ============================== =====================================
Signal                         Dir   Type                           Meaning
============================== ===== ============================== =====================================
retry_assembler_expect_valid   out   logic                          pulse: stage reads issued
retry_assembler_expect         out   lsh_expect_t                   {sense epoch, slot}, strobe mask
assembler_retry_pkt_valid      in    logic                          pulse: a counted packet ended
assembler_retry_pkt            in    lsh_pkt_report_t
assembler_retry_done_valid     in    logic                          pulse: all expected packets ended
assembler_retry_done           in    lsh_sense_done_t
engine_retry_result_valid      in    logic [NUM_ENGINES]
retry_engine_result_ready      out   logic [NUM_ENGINES]
engine_retry_result            in    lsh_dec_result_t [NUM_ENGINES]
bf_retry_result_valid          in    logic                          first-pass result
retry_bf_result_ready          out   logic                          low while an engine result is taken
bf_retry_result                in    lsh_dec_result_t
output_retry_verdict_valid     in    logic                          pulse: CRC and write outcome
output_retry_verdict           in    lsh_verdict_t
retry_output_end_valid         out   logic                          job end for its record
retry_output_end_ready         in    logic
retry_output_end               out   lsh_job_end_t
output_retry_end_done_valid    in    logic                          pulse: record written
output_retry_end_done_slot     in    [SLOT_W-1:0]
regs_retry_rebuild_watchdog    in    [31:0]                         REBUILD_WDOG
retry_output_rb_valid          out   logic                          rebuild command
retry_output_rb                out   lsh_rb_cmd_t                   RB_OWN, RB_MEMBER, RB_FINAL, RB_RELEASE
output_retry_rb_ready          in    logic
output_retry_rb_fault_valid    in    logic                          pulse: the output's owner or pass upset
output_retry_rb_fault_begun    in    logic                          the final write had begun
============================== ===== ============================== =====================================

3.5 Assembler and codeword buffer
---------------------------------

lsh_assembler checks each packet against the expectation of its slot and
accumulates the bins. A strobe-7 packet adds 4 for each bit read as 1 and a
victim packet adds 1, and the first packet of a stage that reaches a row
starts it from 4 x neighbor_preset, so the bins of a neighbor stage come out
the same in any packet order. A merge needs a read and a write for every
sense beat, so the assembler has a read lane and a write lane. lsh_cwbuf
serves the assembler and each engine's load in request order on each port.
A read on the assembler lane accepted in cycle t returns in cycle t + 3.
Each engine lane has a queue of two entries, and cwbuf_engine_req_ready is low only
while that queue is full, so it never depends on the assembler's requests.
While the queue is empty an engine read goes straight to the bank
arbitration and is queued only when it loses its bank. An engine read
accepted in cycle t therefore returns in cycle t + 3 when its bank is free
and in cycle t + 28 at the latest. A response in cycle r carries the row as
written by every write accepted up to cycle r - 3. In each bank the write
lane wins, then the assembler read, then the engine reads in turn, and the
first-pass lane comes last. The
slot, row and write data of every lane are registered before the bank
addresses and the write parity are formed, so no input reaches a flop
through an adder or the row-parity tree. A row whose merge read failed its parity check is
written back poisoned, so the engine load reports the error.

The first-pass engine reads through a third lane (bf_cwbuf_req_valid and
the signals beside it) with the same queue of two entries and the same
response timing as an engine lane. Its response (lsh_buf_hard_rsp_t) holds
the hard read of the row, one bit a bin that is 1 where the bin is not zero,
and the parity flag. Each bank forms these 256 bits from its read beside the
parity check, so the lane's multiplexer and response register are a third of
a row wide. The lane is granted a bank only when no
other lane asks for that bank in the cycle, and it never sets a hold, so
the assembler and the engines see the buffer exactly as they would with
the lane idle. A merge stream uses two bank accesses a column and two
engine loads use the other two, so a first-pass load during both can wait
until they end, and its response latency has no bound. Its parity errors
are reported in its responses and logged BUF_PARITY as for an engine read.
Until the block drives the lane, its inputs default to idle.

Short packets can keep one bank busy on both assembler lanes in every cycle,
so an engine read that has waited 8 cycles at the head of its lane holds
its bank, and
cwbuf_assembler_req_ready is then low for every row of that bank until the
engine is granted. Each engine lane keeps this in a one-hot FSM (idle, wait
and active, in lsh_cwbuf_hold) checked by lsh_fsm_check, with the wait count
beside it. The reads themselves stay in the lane's queue, so an illegal state
loses none. It logs FSM_ILLEGAL with the slot of the lane's last read. The
bank last waited for stays held in the cycle of the fault, and the FSM
restarts in the active state when a read is waiting and in the idle state
otherwise, so the fault never lengthens an engine read's wait past the
bound below. The assembler lets a plain write (a row the stage has not
written yet) leave its issue stage only with ready for its row as well, so
every write follows a ready row by exactly 3 cycles and the bank is clear of
the assembler 3 cycles after the hold starts. An engine read is therefore
granted after at most 12 cycles of waiting (8 to the hold, 3 for the writes in
flight and 1 behind the other engine), and returns at most 28 cycles after
it was accepted (1 into the queue, 12 behind the read ahead of it, 12 of
its own and 3 to the data). The rows of a 148-beat packet visit
the four banks in turn, so an engine read never waits long enough to set the
hold during ordinary traffic and the assembler keeps taking one beat per
cycle.

The assembler classifies a packet at its first beat and reports it to the
retry sequencer at its last beat only when it counts as a return, so the
sequencer's count of outstanding reads never drops for a repeated or late
packet. Each slot keeps the strobes counted in its current stage and the
number of rows the stage has written. A beat of a row below that number is
merged, and a beat past it is written plainly, so a short packet early in a
stage never leaves later packets to merge into rows the stage did not
write. A clear from the sequencer empties the slot's strobe mask but keeps
that record, because the reads of a stage that was left go on counting until
they return. The classification compares all six bits of the sense epoch.

Each bank holds 1,184 rows (37 rows of each of the 32 slots). A row is
stored as 768 data bits in an array of 256 x 256 macros, 5 deep and 3 wide,
and 32 parity bits in an array of 256 x 32 macros, 5 deep, with the same
address. Data bit i is covered by parity bit i mod 32, so each parity bit
covers 24 bits and adjacent bits fall in different groups. A poisoned row is
written with parity bit 0 inverted. Every read checks all 32 bits. The check
is made on each bank's read ahead of the multiplexer that routes the row to
its port, so only the error bit passes through that multiplexer and the
row-parity tree starts at the bank output.

============================== ===== =========================== =====================================
Signal                         Dir   Type                        Meaning
============================== ===== =========================== =====================================
assembler_cwbuf_req_valid      out   logic                       merge read of one row
cwbuf_assembler_req_ready      in    logic                       also given for a row with valid low
assembler_cwbuf_req            out   lsh_buf_req_t               write is 0 on this lane
assembler_cwbuf_wr_valid       out   logic                       write of one row, never stalled
assembler_cwbuf_wr             out   lsh_buf_req_t
assembler_cwbuf_wr_poison      out   logic                       store the row with bad parity
cwbuf_assembler_rsp_valid      in    logic                       read data
cwbuf_assembler_rsp            in    lsh_buf_rsp_t
engine_cwbuf_req_valid         in    logic [NUM_ENGINES]         read of one row
cwbuf_engine_req_ready         out   logic [NUM_ENGINES]         low only while the lane's queue is full
engine_cwbuf_req               in    lsh_buf_req_t [NUM_ENGINES]
cwbuf_engine_rsp_valid         out   logic [NUM_ENGINES]
cwbuf_engine_rsp               out   lsh_buf_rsp_t [NUM_ENGINES]
bf_cwbuf_req_valid             in    logic                       first-pass read of one row, default 0
cwbuf_bf_req_ready             out   logic                       low only while the lane's queue is full
bf_cwbuf_req                   in    lsh_buf_req_t               write is 0 on this lane
cwbuf_bf_rsp_valid             out   logic                       hard read in request order
cwbuf_bf_rsp                   out   lsh_buf_hard_rsp_t
============================== ===== =========================== =====================================

3.6 Engine
----------

lsh_engine takes a job into its idle APP bank, loads it, decodes it when the
active bank is free, reports the result and unloads the hard decisions of a
converged decode. Its table copies are written from the register bus.

============================== ===== ===================== ==========================================
Signal                         Dir   Type                  Meaning
============================== ===== ===================== ==========================================
regs_all_tbl_wr_valid          in    logic                 table write (code, LLR, schedule, profile)
regs_all_tbl_wr                in    lsh_tbl_wr_t
sched_engine_dispatch_valid    in    logic                 job into the idle bank
engine_sched_dispatch_ready    out   logic                 the idle bank is free
sched_engine_dispatch          in    lsh_job_ctx_t
sched_engine_revoke_valid      in    logic                 pulse: take back the loaded job
engine_sched_revoke_ack_valid  out   logic                 pulse: revoke answered
engine_sched_revoke_ack_hit    out   logic                 1 = removed before its decode began
engine_sched_start_valid       out   logic                 pulse: decode began, no revoke after
engine_sched_end_valid         out   logic                 pulse: decode ended
engine_sched_end_cycles        out   [CYCLE_W-1:0]         engine cycles of that decode
retry_engine_stop_valid        in    logic                 pulse: stop this job (abort, watchdog)
retry_engine_stop_jid          in    lsh_jid_t
engine_cwbuf_req_valid         out   logic                 read of one row of the job's slot
cwbuf_engine_req_ready         in    logic
engine_cwbuf_req               out   lsh_buf_req_t
cwbuf_engine_rsp_valid         in    logic                 row data in request order
cwbuf_engine_rsp               in    lsh_buf_rsp_t
engine_retry_result_valid      out   logic                 decode result
retry_engine_result_ready      in    logic
engine_retry_result            out   lsh_dec_result_t
engine_output_unload_valid     out   logic                 one information column
output_engine_unload_ready     in    logic
engine_output_unload_data      out   [DATA_W-1:0]          column c, bit z is codeword bit 256c + z
engine_output_unload_last      out   logic                 column 131
engine_output_unload_hdr       out   lsh_unload_hdr_t      job, with every beat
engine_regs_event_valid        out   logic
engine_regs_event              out   lsh_event_t
============================== ===== ===================== ==========================================

The result of a decode is sent when the decode ends. Its unsat field is U of
the last iteration that ran all 16 layers (0 for a stop on layer 15), and
engine_sched_end_valid pulses once for every dispatch that is not revoked,
with zero cycles when no decode ran. Table writes carry the word index inside
their window (for example 128p + 4(i - 1) + b for the schedule). A converged decode is
then unloaded as columns 0 to 131 in order, while the next job may already
decode. A job stopped by retry_engine_stop ends at the next layer boundary,
or at once while loading or loaded, with aborted set in its result. A
parity error on the load gives a result with parity_error set and no decode.
A stop that arrives after the decode's last layer has completed is ignored,
and the result reports the outcome of the decode.

The decode and load FSMs are one-hot. An illegal value of the decode FSM
drains the pipeline and ends the decode in hand with fault set in its result,
and no unload. An illegal value of the load FSM during a load drains the
outstanding row reads and reports the job with fault set, without a decode.
The idle load FSM holds no job, so an upset there is only logged, and a job
whose load has finished keeps it. Such a job starts its decode once the load
FSM is idle again. Neither FSM's upset touches the job held by the other.

The stopping decision sits in lsh_dec_stop beside the decode FSM. It keeps
the clean run, the cap check, the iteration sum of unsatisfied counts and the
stall rule of the interface specification (section 4.5). A layer's
unsatisfied count reaches the control two cycles after the layer is
finalized, and its done status at least six cycles after it. The rule
compares the registered sum with best plus the margin in the first cycle
after the sum is registered and updates best, count and the next margin in
the second, so only a registered stall flag is looked at when the last
layer's done status arrives. A bound checker asserts this order. A stall
ends the decode through the same path as a convergence stop, so the layers
behind it are squashed with no added cycle, and the result reports stalled
with its real cycle count.

The engine keeps a Q FIFO of 40 pairs and at most eight layers open at once.
The load takes one row per cycle with a four-cycle tail for the histogram, the
unload one column per cycle through a four-entry output FIFO, and every
decode end drains the pipeline for at least three cycles plus the Q FIFO.

A layer's check records are stored as eight words of 32 lanes (672 bits), at
address 8l + w for layer l and word w. The finalized record of a layer stays
in the check-node stage, which writes it to the RAM one word per cycle and
also hands it to the APP write-back when the layer's write-back begins. For
every layer past the first iteration, the eight words are read into a
read-ahead buffer while the layer before runs, starting in the cycle after
the first pair of the layer before is released. The buffer is copied to the old-record
register as the layer's first pair reaches the Q stage. A read-ahead waits
while the same layer is being written.

Two release rules of the interlock keep this order. A layer's first pair waits
until its read-ahead is complete, ten cycles after the previous layer's first
pair at the earliest. A layer's last pair waits until every earlier layer has
begun its write-back, so a finalized record is still in place for its eight
write cycles and for the write-back. The code table of the tests has 17 or 18
pairs in every layer, so neither rule stalls a decode with it.

The memories of one engine are listed below. Arrays up to 4,096 bits are
flops and are not listed.

=================== ======================= ================== ===== ======
Memory              Words x bits            Macro              Tiles Depth
=================== ======================= ================== ===== ======
APP                 2 banks x 2 sets of     fakeregfile_128x64 128   58%
                    74 x 2,048
check records       128 x 672               fakeregfile_128x64 11    100%
Q signs             320 x 512               fakeregfile_128x64 24    83%
Q FIFO              40 x 4,645              fakeregfile_64x64  73    63%
code table          320 x 32                fakeregfile_128x64 3     83%
schedule table      2,048 x 7               fakeregfile_128x64 16    100%
=================== ======================= ================== ===== ======

An engine thus holds 182 fakeregfile_128x64 and 73 fakeregfile_64x64 tiles,
255 in all, with 68,211 um^2 of macro footprint (113,455 um^2 with the 2 um
halos). The read-ahead buffer adds 5,376 flops.

3.7 First-pass engine
---------------------

lsh_bf decodes the hard read of stage F by gradient-descent bit flipping
over the code table of the min-sum engines. It holds two jobs, one decoding
and one loading or loaded, in two banks of x and y (148 x 256 bits each, in
lsh_ram_1r1w). The x and y banks and the copy of the code table take 35
fakeregfile_128x64 macros. Jobs take the banks in turn, and results leave in
dispatch order. A converged decode reports its result before its unload, as
an engine does, and its bank is freed once both are done.

=================== ==================================================================
Module              Function
=================== ==================================================================
lsh_bf              bank state, dispatch, stop, result, scheduler pulses, events
lsh_bf_walk         code-table copy from the table bus and the column view walk
lsh_bf_load         the hard read y of the slot's rows through the buffer's third lane
lsh_bf_decode       syndrome pass, iteration and column sequencing, stop and cap
lsh_bf_datapath     the four-stage update loop and the pipelined zero detect
lsh_bf_unload       the 132 information columns of x to the output
lsh_bf_banks        the x and y banks
lsh_bf_profile      first-pass caps and thresholds of both table banks
=================== ==================================================================

The column view holds up to four (layer, shift) entries per base column in
four flop arrays of 148 x 13 bits. The walk runs at the enable that follows a
write to CODE_PAIR or CODE_LAYER. It reads the pair table in order and adds
each circulant to its column, and a fifth circulant or a second one of a
layer marks the table unusable. The walk writes each column with a
read-modify-write, which is why the view stays in flops.

A decode first forms S = H.y in a pass of its own (148 cycles), then runs one
base column a cycle with no gap between iterations. The update loop has
four stages, as below. The syndrome is read in stage 1 and written at the
end of stage 4, so the column four slots later is the first to see a
column's flips, which is the visibility distance FP_VISIBLE of the
specification.

======= ==================================================================
Stage   Work
======= ==================================================================
1       select the syndrome rows of the column's circulants
2       rotate each row into the column frame (256-bit rotators)
3       energy and flip decision, first four levels of the rotation back,
        decode of the rows each circulant updates
4       last four levels of the rotation back, XOR into the syndrome
5, 6    4,096-bit zero detect of the updated syndrome
======= ==================================================================

A bit flips when 1 + w - 2u <= -theta for a column of w circulants with u of
them unsatisfied, so stage 3 compares u with a limit formed from theta
ahead of the column. The x of a column is written once its zero detect is
known, and no column after the stop column writes x.
A capped decode takes 148 x cap + 159 cycles against the charge of
148 x (cap + 1) + 16.

The decode, load, unload and walk FSMs are one-hot under lsh_fsm_check. A
decode fault drains the update loop and reports the job with its fault
flag, and the job in the other bank stays as it is. A load fault restarts
the load from column 0. An unload fault carries on or restarts behind a
discard pulse to the output. A walk fault restarts the walk.

3.8 Output
----------

lsh_output stages each unload, checks the CRC, writes the data of a good
decode and returns the verdict after the last B response. It takes unloads
from three sources, the two engines and the first-pass engine, each with a
staging buffer and a CRC of its own, so no source multiplexer sits ahead of
a CRC. A round robin picks the next staged job among the sources. A discard
pulse of a source frees the part it has staged, gives no verdict and takes
that source's unload again from column 0. It then writes
the record of every job end and every rejected descriptor. Every unloaded job
gets a verdict, and a job end is held while its slot still has data staged
or in flight. Records are written one at a time, each after the B response of
the one before.

The output's connections are listed in the tables of sections 3.2, 3.4 and
3.6. Its own ports to the register block are output_regs_count,
output_regs_busy and its event port.

The output also holds the rebuild accumulator of section 5.10 of the
interface specification, in lsh_output_rebuild. The retry sequencer grants
it to one owner at a time and drives it with the commands below, which move
when valid and ready are both high. Ready is high while no pass runs.

============================== ===== ============== ==========================================
Signal                         Dir   Type           Meaning
============================== ===== ============== ==========================================
retry_output_rb_valid          in    logic          command
output_retry_rb_ready          out   logic          no pass in hand
retry_output_rb                in    lsh_rb_cmd_t   op, jid, crc_adjust, dest_addr
output_retry_rb_fault_valid    out   logic          pulse: owner register or pass state upset
output_retry_rb_fault_begun    out   logic          the owner's final write had begun
============================== ===== ============== ==========================================

The commands act as listed below.

========== ====================================================================
Command    Effect
========== ====================================================================
RB_OWN     owner set to jid.slot, member forgotten, accumulator marked empty
RB_MEMBER  member jid and crc_adjust latched
RB_FINAL   check pass of the accumulator, then its write to dest_addr
RB_RELEASE owner and member cleared
========== ====================================================================

An unload from either engine whose header jid equals the latched member jid
is a member unload. The match is made at its first beat in the engine's
staging, so an unload sent again after a discard is matched again, and the
member is forgotten at its last beat. A member is staged and checked like
any unload, with the CRC of a zero part (0xA68164CE) added before the
compare when crc_adjust is set, but it is never offered to the writer. A
member whose CRC matches goes to the XOR pass once the writer has read the
other buffer of its source. The pass then takes that source's staging read
port, and the round robin passes the source over until the pass ends.

The XOR pass reads one column a cycle from the staging buffer and the
accumulator, checks the accumulator row's parity, and writes the sum with
new parity three cycles after the read. The first member after RB_OWN is
written without reading the accumulator. RB_FINAL reads the 132 rows once
into a CRC-32C checker of its own. A match hands the accumulator to the
writer as a fourth source, ahead of any staged job, so its bursts follow
the rules of any job's data and the owner's record waits for every
response. Each pass ends with one verdict, listed below.

=========== ================================ ============== =====
Pass        Outcome                          Verdict        begun
=========== ================================ ============== =====
member      CRC mismatch                     VERDICT_CRC    0
XOR         every column summed              VERDICT_OK     0
XOR         accumulator parity error         VERDICT_PARITY 0
XOR         no owner                         VERDICT_CRC    0
check       CRC mismatch, no owner or empty  VERDICT_CRC    0
check       accumulator parity error         VERDICT_PARITY 0
write       every response OKAY              VERDICT_OK     1
write       an error response                VERDICT_DMA    1
write       accumulator parity error         VERDICT_PARITY 1
=========== ================================ ============== =====

A parity error found by the writer, or a fault during the write, poisons
the rebuilt write. Each later beat of it leaves with no strobe, no further
burst is issued, and the bursts already issued finish with zero strobes.
Up to four beats already queued for the data channel are still written.
Each pass with a parity error logs one BUF_PARITY event with the owner's
slot.

The accumulator is a lsh_ram_1r1w of 132 words of 288 bits, the 256 data
bits and 32 parity bits, bit i of the data falling in parity group i mod
32. It takes 10 fakeregfile_128x64 tiles, two rows of five, at 52% of
their depth. The owner register is kept in three copies compared in every
cycle, and the pass state is one-hot over six states (idle, XOR, check,
offer, write, verdict). A difference between the copies or an illegal pass
state logs FSM_ILLEGAL with the owner's slot and pulses
output_retry_rb_fault_valid. The pass in hand is dropped with no verdict.
Its staging buffer is released, its member's slot is freed, and a rebuilt
write in hand is poisoned, which sets begun. The output then has no owner
until the next RB_OWN. The member jid is kept by majority over the copies,
so a member that unloads after the fault still never reaches DRAM. It is
answered VERDICT_CRC, as no owner holds the accumulator.
A member still awaited at a fault or an RB_OWN becomes the void member,
whose late unload is answered VERDICT_CRC with no write and no XOR, and it
is forgotten at that unload, at a member command with its jid, or at
another unload of its slot while no owner holds that slot.

An unload whose jid is not the member's is handled as in release 1.3, and
with no rebuild command the output runs cycle for cycle as in release 1.3.
