# =============================================================================
# tests.mk : top-level tests
# =============================================================================

TOP_VECTORS := $(BUILD)/vectors/top
TOP_MODEL   := dv/model/lsh_top_tests.py dv/model/lsh_system.py dv/model/lsh_code.py \
               dv/model/lsh_decoder.py dv/model/lsh_bf.py dv/tests/cases/code_table.hex \
               dv/tests/cases/stall_codewords.txt dv/model/lsh_coupling.py \
               $(wildcard dv/model/lsh_nbr_tests.py)

$(TOP_VECTORS)/%/program.txt: $(TOP_MODEL)
	$(PYTHON) dv/model/lsh_top_tests.py $* $(@D)

# =============================================================================
# CI set
# =============================================================================

TESTS += top_smoke
top_smoke_FILES := dv/top/tb_lsh_top.f
top_smoke_TOP   := tb_lsh_top
top_smoke_ARGS  := +vectors=$(TOP_VECTORS)/top_smoke +seed=1
top_smoke_DEPS  := $(TOP_VECTORS)/top_smoke/program.txt

TESTS += top_e2e_wear
top_e2e_wear_FILES := dv/top/tb_lsh_top.f
top_e2e_wear_TOP   := tb_lsh_top
top_e2e_wear_ARGS  := +vectors=$(TOP_VECTORS)/top_e2e_wear +seed=2
top_e2e_wear_DEPS  := $(TOP_VECTORS)/top_e2e_wear/program.txt

TESTS += top_backpressure
top_backpressure_FILES := dv/top/tb_lsh_top.f
top_backpressure_TOP   := tb_lsh_top
top_backpressure_ARGS  := +vectors=$(TOP_VECTORS)/top_backpressure +seed=3
top_backpressure_DEPS  := $(TOP_VECTORS)/top_backpressure/program.txt

TESTS += top_decode_corners
top_decode_corners_FILES := dv/top/tb_lsh_top.f
top_decode_corners_TOP   := tb_lsh_top
top_decode_corners_ARGS  := +vectors=$(TOP_VECTORS)/top_decode_corners +seed=4
top_decode_corners_DEPS  := $(TOP_VECTORS)/top_decode_corners/program.txt

# history cache hits, misses and clearing
TESTS += top_history_cache
top_history_cache_FILES := dv/top/tb_lsh_top.f
top_history_cache_TOP   := tb_lsh_top
top_history_cache_ARGS  := +vectors=$(TOP_VECTORS)/top_history_cache +seed=24
top_history_cache_DEPS  := $(TOP_VECTORS)/top_history_cache/program.txt

# cache entries across page types and a shorter table
TESTS += top_hcache_page_type
top_hcache_page_type_FILES := dv/top/tb_lsh_top.f
top_hcache_page_type_TOP   := tb_lsh_top
top_hcache_page_type_ARGS  := +vectors=$(TOP_VECTORS)/top_hcache_page_type +seed=29
top_hcache_page_type_DEPS  := $(TOP_VECTORS)/top_hcache_page_type/program.txt

TESTS += top_intake_errors
top_intake_errors_FILES := dv/top/tb_lsh_top.f
top_intake_errors_TOP   := tb_lsh_top
top_intake_errors_ARGS  := +vectors=$(TOP_VECTORS)/top_intake_errors +seed=5
top_intake_errors_DEPS  := $(TOP_VECTORS)/top_intake_errors/program.txt

TESTS += top_ring_full
top_ring_full_FILES := dv/top/tb_lsh_top.f
top_ring_full_TOP   := tb_lsh_top
top_ring_full_ARGS  := +vectors=$(TOP_VECTORS)/top_ring_full +seed=6
top_ring_full_DEPS  := $(TOP_VECTORS)/top_ring_full/program.txt

TESTS += top_dma_error
top_dma_error_FILES := dv/top/tb_lsh_top.f
top_dma_error_TOP   := tb_lsh_top
top_dma_error_ARGS  := +vectors=$(TOP_VECTORS)/top_dma_error +seed=7
top_dma_error_DEPS  := $(TOP_VECTORS)/top_dma_error/program.txt

TESTS += top_sense_errors
top_sense_errors_FILES := dv/top/tb_lsh_top.f
top_sense_errors_TOP   := tb_lsh_top
top_sense_errors_ARGS  := +vectors=$(TOP_VECTORS)/top_sense_errors +seed=8
top_sense_errors_DEPS  := $(TOP_VECTORS)/top_sense_errors/program.txt

# packet copies within their stage and after it
TESTS += top_sense_duplicate
top_sense_duplicate_FILES := dv/top/tb_lsh_top.f
top_sense_duplicate_TOP   := tb_lsh_top
top_sense_duplicate_ARGS  := +vectors=$(TOP_VECTORS)/top_sense_duplicate +seed=27
top_sense_duplicate_DEPS  := $(TOP_VECTORS)/top_sense_duplicate/program.txt

TESTS += top_sense_stale_copy
top_sense_stale_copy_FILES := dv/top/tb_lsh_top.f
top_sense_stale_copy_TOP   := tb_lsh_top
top_sense_stale_copy_ARGS  := +vectors=$(TOP_VECTORS)/top_sense_stale_copy +seed=28
top_sense_stale_copy_DEPS  := $(TOP_VECTORS)/top_sense_stale_copy/program.txt

TESTS += top_reset_traffic
top_reset_traffic_FILES := dv/top/tb_lsh_top.f
top_reset_traffic_TOP   := tb_lsh_top
top_reset_traffic_ARGS  := +vectors=$(TOP_VECTORS)/top_reset_traffic +seed=9
top_reset_traffic_DEPS  := $(TOP_VECTORS)/top_reset_traffic/program.txt

# starts every flop from a random two-state value
TESTS += top_random_init
top_random_init_FILES       := dv/top/tb_lsh_top.f
top_random_init_TOP         := tb_lsh_top
top_random_init_ARGS        := +vectors=$(TOP_VECTORS)/top_random_init +seed=10
top_random_init_DEPS        := $(TOP_VECTORS)/top_random_init/program.txt
top_random_init_RANDOM_INIT := lsh_top

TESTS += top_throughput
top_throughput_FILES := dv/top/tb_lsh_top.f
top_throughput_TOP   := tb_lsh_top
top_throughput_ARGS  := +vectors=$(TOP_VECTORS)/top_throughput +seed=11
top_throughput_DEPS  := $(TOP_VECTORS)/top_throughput/program.txt

# =============================================================================
# Slot-protocol counterexamples, with the job probe (and the upsets) bound into lsh_top
# =============================================================================

TESTS += top_cex_packet_in_flight
top_cex_packet_in_flight_FILES := dv/top/tb_lsh_top_cex.f
top_cex_packet_in_flight_TOP   := tb_lsh_top
top_cex_packet_in_flight_ARGS  := +vectors=$(TOP_VECTORS)/top_cex_packet_in_flight +seed=31
top_cex_packet_in_flight_DEPS  := $(TOP_VECTORS)/top_cex_packet_in_flight/program.txt

TESTS += top_cex_ready_timeout
top_cex_ready_timeout_FILES := dv/top/tb_lsh_top_cex.f
top_cex_ready_timeout_TOP   := tb_lsh_top
top_cex_ready_timeout_ARGS  := +vectors=$(TOP_VECTORS)/top_cex_ready_timeout +seed=32
top_cex_ready_timeout_DEPS  := $(TOP_VECTORS)/top_cex_ready_timeout/program.txt

TESTS += top_cex_result_race
top_cex_result_race_FILES := dv/top/tb_lsh_top_cex.f
top_cex_result_race_TOP   := tb_lsh_top
top_cex_result_race_ARGS  := +vectors=$(TOP_VECTORS)/top_cex_result_race +seed=33
top_cex_result_race_DEPS  := $(TOP_VECTORS)/top_cex_result_race/program.txt

TESTS += top_cex_abort_unload
top_cex_abort_unload_FILES := dv/top/tb_lsh_top_cex.f
top_cex_abort_unload_TOP   := tb_lsh_top
top_cex_abort_unload_ARGS  := +vectors=$(TOP_VECTORS)/top_cex_abort_unload +seed=34
top_cex_abort_unload_DEPS  := $(TOP_VECTORS)/top_cex_abort_unload/program.txt

TESTS += top_cex_stage_drain
top_cex_stage_drain_FILES := dv/top/tb_lsh_top_upset.f
top_cex_stage_drain_TOP   := tb_lsh_top
top_cex_stage_drain_ARGS  := +vectors=$(TOP_VECTORS)/top_cex_stage_drain +seed=35
top_cex_stage_drain_DEPS  := $(TOP_VECTORS)/top_cex_stage_drain/program.txt

TESTS += top_cex_sensing_upset
top_cex_sensing_upset_FILES := dv/top/tb_lsh_top_upset.f
top_cex_sensing_upset_TOP   := tb_lsh_top
top_cex_sensing_upset_ARGS  := +vectors=$(TOP_VECTORS)/top_cex_sensing_upset +seed=36
top_cex_sensing_upset_DEPS  := $(TOP_VECTORS)/top_cex_sensing_upset/program.txt

TESTS += top_cex_issue_upset
top_cex_issue_upset_FILES := dv/top/tb_lsh_top_upset.f
top_cex_issue_upset_TOP   := tb_lsh_top
top_cex_issue_upset_ARGS  := +vectors=$(TOP_VECTORS)/top_cex_issue_upset +seed=37
top_cex_issue_upset_DEPS  := $(TOP_VECTORS)/top_cex_issue_upset/program.txt

# =============================================================================
# Long runs, with LONG=1
# =============================================================================

ifdef LONG
TESTS += top_throughput_long
top_throughput_long_FILES := dv/top/tb_lsh_top.f
top_throughput_long_TOP   := tb_lsh_top
top_throughput_long_ARGS  := +vectors=$(TOP_VECTORS)/top_throughput_long +seed=12 +watchdog=20000000
top_throughput_long_DEPS  := $(TOP_VECTORS)/top_throughput_long/program.txt

TESTS += top_e2e_long
top_e2e_long_FILES := dv/top/tb_lsh_top.f
top_e2e_long_TOP   := tb_lsh_top
top_e2e_long_ARGS  := +vectors=$(TOP_VECTORS)/top_e2e_long +seed=13 +watchdog=20000000
top_e2e_long_DEPS  := $(TOP_VECTORS)/top_e2e_long/program.txt

TESTS += top_e2e_long_2
top_e2e_long_2_FILES := dv/top/tb_lsh_top.f
top_e2e_long_2_TOP   := tb_lsh_top
top_e2e_long_2_ARGS  := +vectors=$(TOP_VECTORS)/top_e2e_long_2 +seed=14 +watchdog=20000000
top_e2e_long_2_DEPS  := $(TOP_VECTORS)/top_e2e_long_2/program.txt

TESTS += top_e2e_long_3
top_e2e_long_3_FILES := dv/top/tb_lsh_top.f
top_e2e_long_3_TOP   := tb_lsh_top
top_e2e_long_3_ARGS  := +vectors=$(TOP_VECTORS)/top_e2e_long_3 +seed=15 +watchdog=20000000
top_e2e_long_3_DEPS  := $(TOP_VECTORS)/top_e2e_long_3/program.txt

# use case 1 with stall detection on in five of the eight profiles
TESTS += top_e2e_stall_long
top_e2e_stall_long_FILES := dv/top/tb_lsh_top.f
top_e2e_stall_long_TOP   := tb_lsh_top
top_e2e_stall_long_ARGS  := +vectors=$(TOP_VECTORS)/top_e2e_stall_long +seed=16 +watchdog=20000000
top_e2e_stall_long_DEPS  := $(TOP_VECTORS)/top_e2e_stall_long/program.txt

# use case 1 with first-pass jobs
TESTS += top_fp_long
top_fp_long_FILES := dv/top/tb_lsh_top.f
top_fp_long_TOP   := tb_lsh_top
top_fp_long_ARGS  := +vectors=$(TOP_VECTORS)/top_fp_long +seed=17 +watchdog=20000000
top_fp_long_DEPS  := $(TOP_VECTORS)/top_fp_long/program.txt

# use case 1 with coupling and neighbor stages
TESTS += top_nbr_wear_long
top_nbr_wear_long_FILES := dv/top/tb_lsh_top.f
top_nbr_wear_long_TOP   := tb_lsh_top
top_nbr_wear_long_ARGS  := +vectors=$(TOP_VECTORS)/top_nbr_wear_long +seed=18 +watchdog=20000000
top_nbr_wear_long_DEPS  := $(TOP_VECTORS)/top_nbr_wear_long/program.txt
endif

# =============================================================================
# Full retry table, reserved slots and lost reads
# =============================================================================

TESTS += top_full_table
top_full_table_FILES := dv/top/tb_lsh_top.f
top_full_table_TOP   := tb_lsh_top
top_full_table_ARGS  := +vectors=$(TOP_VECTORS)/top_full_table +seed=41
top_full_table_DEPS  := $(TOP_VECTORS)/top_full_table/program.txt

TESTS += top_queue_disable_reserved
top_queue_disable_reserved_FILES := dv/top/tb_lsh_top.f
top_queue_disable_reserved_TOP   := tb_lsh_top
top_queue_disable_reserved_ARGS  := +vectors=$(TOP_VECTORS)/top_queue_disable_reserved +seed=42
top_queue_disable_reserved_DEPS  := $(TOP_VECTORS)/top_queue_disable_reserved/program.txt

# waits out the quarantine delay of 2^20 cycles
TESTS += top_read_lost
top_read_lost_FILES := dv/top/tb_lsh_top.f
top_read_lost_TOP   := tb_lsh_top
top_read_lost_ARGS  := +vectors=$(TOP_VECTORS)/top_read_lost +seed=43
top_read_lost_DEPS  := $(TOP_VECTORS)/top_read_lost/program.txt

# =============================================================================
# Storage faults, with the inject module bound into lsh_top
# =============================================================================

TESTS += top_buf_parity
top_buf_parity_FILES := dv/top/tb_lsh_top_inject.f
top_buf_parity_TOP   := tb_lsh_top
top_buf_parity_ARGS  := +vectors=$(TOP_VECTORS)/top_buf_parity +seed=44
top_buf_parity_DEPS  := $(TOP_VECTORS)/top_buf_parity/program.txt

TESTS += top_ptr_fatal
top_ptr_fatal_FILES := dv/top/tb_lsh_top_inject.f
top_ptr_fatal_TOP   := tb_lsh_top
top_ptr_fatal_ARGS  := +vectors=$(TOP_VECTORS)/top_ptr_fatal +seed=45
top_ptr_fatal_DEPS  := $(TOP_VECTORS)/top_ptr_fatal/program.txt

# =============================================================================
# Every input offered a transfer through a reset in mid-traffic
# =============================================================================

TESTS += top_reset_offer
top_reset_offer_FILES := dv/top/tb_lsh_top.f
top_reset_offer_TOP   := tb_lsh_top
top_reset_offer_ARGS  := +vectors=$(TOP_VECTORS)/top_reset_offer +seed=46
top_reset_offer_DEPS  := $(TOP_VECTORS)/top_reset_offer/program.txt

# =============================================================================
# Stall detection
# =============================================================================

# wear and retention mix with stalled, deferred and overtaken stalls
TESTS += top_stall_wear
top_stall_wear_FILES := dv/top/tb_lsh_top.f
top_stall_wear_TOP   := tb_lsh_top
top_stall_wear_ARGS  := +vectors=$(TOP_VECTORS)/top_stall_wear +seed=47
top_stall_wear_DEPS  := $(TOP_VECTORS)/top_stall_wear/program.txt

# QSTALL of every queue against the records, with a parity error on a load
TESTS += top_stall_counters
top_stall_counters_FILES := dv/top/tb_lsh_top_inject.f
top_stall_counters_TOP   := tb_lsh_top
top_stall_counters_ARGS  := +vectors=$(TOP_VECTORS)/top_stall_counters +seed=48
top_stall_counters_DEPS  := $(TOP_VECTORS)/top_stall_counters/program.txt

# =============================================================================
# First pass
# =============================================================================

# first-pass jobs over the wear sets of use case 1, with opcode-1 jobs
TESTS += top_fp_wear
top_fp_wear_FILES := dv/top/tb_lsh_top.f
top_fp_wear_TOP   := tb_lsh_top
top_fp_wear_ARGS  := +vectors=$(TOP_VECTORS)/top_fp_wear +seed=61
top_fp_wear_DEPS  := $(TOP_VECTORS)/top_fp_wear/program.txt

# abort, watchdog, sense error and buffer parity in stage F
TESTS += top_fp_events
top_fp_events_FILES := dv/top/tb_lsh_top_inject.f
top_fp_events_TOP   := tb_lsh_top
top_fp_events_ARGS  := +vectors=$(TOP_VECTORS)/top_fp_events +seed=62
top_fp_events_DEPS  := $(TOP_VECTORS)/top_fp_events/program.txt

# profiles committed under traffic, enables with and without a code write
TESTS += top_fp_tables
top_fp_tables_FILES := dv/top/tb_lsh_top.f
top_fp_tables_TOP   := tb_lsh_top
top_fp_tables_ARGS  := +vectors=$(TOP_VECTORS)/top_fp_tables +seed=63
top_fp_tables_DEPS  := $(TOP_VECTORS)/top_fp_tables/program.txt

# a code table with a column of weight five
TESTS += top_fp_weight5
top_fp_weight5_FILES := dv/top/tb_lsh_top.f
top_fp_weight5_TOP   := tb_lsh_top
top_fp_weight5_ARGS  := +vectors=$(TOP_VECTORS)/top_fp_weight5 +seed=64
top_fp_weight5_DEPS  := $(TOP_VECTORS)/top_fp_weight5/program.txt

# QFPFAIL against the records
TESTS += top_fp_counters
top_fp_counters_FILES := dv/top/tb_lsh_top.f
top_fp_counters_TOP   := tb_lsh_top
top_fp_counters_ARGS  := +vectors=$(TOP_VECTORS)/top_fp_counters +seed=65
top_fp_counters_DEPS  := $(TOP_VECTORS)/top_fp_counters/program.txt

# history-cache entries across first-pass successes and failures
TESTS += top_fp_history
top_fp_history_FILES := dv/top/tb_lsh_top.f
top_fp_history_TOP   := tb_lsh_top
top_fp_history_ARGS  := +vectors=$(TOP_VECTORS)/top_fp_history +seed=67
top_fp_history_DEPS  := $(TOP_VECTORS)/top_fp_history/program.txt

# =============================================================================
# Neighbor stages
# =============================================================================

# coupled jobs over the wear sets of use case 1, neighbor and plain stages
TESTS += top_nbr_wear
top_nbr_wear_FILES := dv/top/tb_lsh_top.f
top_nbr_wear_TOP   := tb_lsh_top
top_nbr_wear_ARGS  := +vectors=$(TOP_VECTORS)/top_nbr_wear +seed=71
top_nbr_wear_DEPS  := $(TOP_VECTORS)/top_nbr_wear/program.txt

# victim reads that fail with the plain table and pass with the neighbor bit
TESTS += top_nbr_rescue
top_nbr_rescue_FILES := dv/top/tb_lsh_top.f
top_nbr_rescue_TOP   := tb_lsh_top
top_nbr_rescue_ARGS  := +vectors=$(TOP_VECTORS)/top_nbr_rescue +seed=72
top_nbr_rescue_DEPS  := $(TOP_VECTORS)/top_nbr_rescue/program.txt

# =============================================================================
# Stops between the pop and the hand-over, with the job and stop probes
# =============================================================================

STOP_VECTORS := $(BUILD)/vectors/topstop

$(STOP_VECTORS)/%/program.txt: dv/model/lsh_stop_tests.py $(TOP_MODEL)
	$(PYTHON) dv/model/lsh_stop_tests.py $* $(@D)

# abort and watchdog stops in the cycles of the pop, the context read and the
# hand-over, min-sum and first-pass jobs
TESTS += top_stop_window
top_stop_window_FILES := dv/top/tb_lsh_top_cex.f
top_stop_window_TOP   := tb_lsh_top
top_stop_window_ARGS  := +vectors=$(STOP_VECTORS)/top_stop_window +seed=38
top_stop_window_DEPS  := $(STOP_VECTORS)/top_stop_window/program.txt

# =============================================================================
# Sense data across the jobs of one slot
# =============================================================================

SLOT_VECTORS := $(BUILD)/vectors/topslot

$(SLOT_VECTORS)/%/program.txt: dv/model/lsh_slot_tests.py dv/top/lsh_tb_pkg.sv \
                               dv/tests/cases/sense_epoch_wrap.txt \
                               dv/tests/cases/sense_short_first.txt \
                               dv/tests/cases/sense_copy_late.txt $(TOP_MODEL)
	$(PYTHON) dv/model/lsh_slot_tests.py $* $(@D)

# late copies of a finished job's packet in a later stage of its slot
TESTS += top_sense_epoch_wrap
top_sense_epoch_wrap_FILES := dv/top/tb_lsh_top.f
top_sense_epoch_wrap_TOP   := tb_lsh_top
top_sense_epoch_wrap_ARGS  := +vectors=$(SLOT_VECTORS)/top_sense_epoch_wrap +seed=101
top_sense_epoch_wrap_DEPS  := $(SLOT_VECTORS)/top_sense_epoch_wrap/program.txt

# short first packets of a stage in fresh and reused slots
TESTS += top_sense_short_first
top_sense_short_first_FILES := dv/top/tb_lsh_top.f
top_sense_short_first_TOP   := tb_lsh_top
top_sense_short_first_ARGS  := +vectors=$(SLOT_VECTORS)/top_sense_short_first +seed=102
top_sense_short_first_DEPS  := $(SLOT_VECTORS)/top_sense_short_first/program.txt

# a late copy of a finished job's packet after 64 short stages of its slot
TESTS += top_sense_copy_late
top_sense_copy_late_FILES := dv/top/tb_lsh_top.f
top_sense_copy_late_TOP   := tb_lsh_top
top_sense_copy_late_ARGS  := +vectors=$(SLOT_VECTORS)/top_sense_copy_late +seed=104
top_sense_copy_late_DEPS  := $(SLOT_VECTORS)/top_sense_copy_late/program.txt

# =============================================================================
# Queues whose weight or QUANTUM is written with 0
# =============================================================================

CREDIT_VECTORS := $(BUILD)/vectors/topcredit

$(CREDIT_VECTORS)/%/program.txt: dv/model/lsh_credit_tests.py dv/model/lsh_slot_tests.py \
                                 dv/tests/cases/zero_credit.txt $(TOP_MODEL)
	$(PYTHON) dv/model/lsh_credit_tests.py $* $(@D)

TESTS += top_zero_credit
top_zero_credit_FILES := dv/top/tb_lsh_top.f
top_zero_credit_TOP   := tb_lsh_top
top_zero_credit_ARGS  := +vectors=$(CREDIT_VECTORS)/top_zero_credit +seed=103
top_zero_credit_DEPS  := $(CREDIT_VECTORS)/top_zero_credit/program.txt
