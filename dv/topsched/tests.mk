# =============================================================================
# tests.mk : queue weight and light-queue wait tests
# =============================================================================

SCHED_VECTORS := $(BUILD)/vectors/topsched
SCHED_MODEL   := dv/model/lsh_sched_tests.py dv/model/lsh_fair_tests.py dv/model/lsh_fp_perf_tests.py \
                 dv/model/lsh_top_tests.py dv/model/lsh_system.py dv/model/lsh_code.py \
                 dv/model/lsh_decoder.py dv/model/lsh_bf.py dv/tests/cases/code_table.hex

$(SCHED_VECTORS)/%/program.txt: $(SCHED_MODEL)
	$(PYTHON) dv/model/lsh_sched_tests.py $* $(@D)

# =============================================================================
# Engine shares of weighted queues
# =============================================================================

# weights 3 and 1, QUANTUM 600, 160 identical capped decodes measured
TESTS += top_sched_weights
top_sched_weights_FILES := dv/topfair/tb_lsh_topfair.f
top_sched_weights_TOP   := tb_lsh_topfair
top_sched_weights_ARGS  := +vectors=$(SCHED_VECTORS)/top_sched_weights +seed=91
top_sched_weights_DEPS  := $(SCHED_VECTORS)/top_sched_weights/program.txt

# weights 3, 1 and 1, QUANTUM 200, 200 identical capped decodes measured
TESTS += top_sched_weights_three
top_sched_weights_three_FILES := dv/topfair/tb_lsh_topfair.f
top_sched_weights_three_TOP   := tb_lsh_topfair
top_sched_weights_three_ARGS  := +vectors=$(SCHED_VECTORS)/top_sched_weights_three +seed=92
top_sched_weights_three_DEPS  := $(SCHED_VECTORS)/top_sched_weights_three/program.txt

# capped decodes against one to three iterations at weights 1, every profile at
# cap 4 and QUANTUM 4,096, two windows of 256 decodes after 48
TESTS += top_sched_share_q4096
top_sched_share_q4096_FILES := dv/topfair/tb_lsh_topfair.f
top_sched_share_q4096_TOP   := tb_lsh_topfair
top_sched_share_q4096_ARGS  := +vectors=$(SCHED_VECTORS)/top_sched_share_q4096 +seed=89
top_sched_share_q4096_DEPS  := $(SCHED_VECTORS)/top_sched_share_q4096/program.txt

# =============================================================================
# Weights with a light queue that drains between its jobs
# =============================================================================

# weights 1 and 7, light queue of one slot fed four descriptors at a time,
# QUANTUM 200 to 600 by seed, every decode capped, NAND 1 to 4 cycles
TESTS += top_sched_drain_weights
top_sched_drain_weights_FILES := dv/topfair/tb_lsh_topfair.f
top_sched_drain_weights_TOP   := tb_lsh_topfair
top_sched_drain_weights_ARGS  := +vectors=$(SCHED_VECTORS)/top_sched_drain_weights +seed=101
top_sched_drain_weights_DEPS  := $(SCHED_VECTORS)/top_sched_drain_weights/program.txt

TESTS += top_sched_drain_weights_seed2
top_sched_drain_weights_seed2_FILES := dv/topfair/tb_lsh_topfair.f
top_sched_drain_weights_seed2_TOP   := tb_lsh_topfair
top_sched_drain_weights_seed2_ARGS  := +vectors=$(SCHED_VECTORS)/top_sched_drain_weights_seed2 +seed=102
top_sched_drain_weights_seed2_DEPS  := $(SCHED_VECTORS)/top_sched_drain_weights_seed2/program.txt

TESTS += top_sched_drain_weights_seed3
top_sched_drain_weights_seed3_FILES := dv/topfair/tb_lsh_topfair.f
top_sched_drain_weights_seed3_TOP   := tb_lsh_topfair
top_sched_drain_weights_seed3_ARGS  := +vectors=$(SCHED_VECTORS)/top_sched_drain_weights_seed3 +seed=103
top_sched_drain_weights_seed3_DEPS  := $(SCHED_VECTORS)/top_sched_drain_weights_seed3/program.txt

TESTS += top_sched_drain_weights_seed4
top_sched_drain_weights_seed4_FILES := dv/topfair/tb_lsh_topfair.f
top_sched_drain_weights_seed4_TOP   := tb_lsh_topfair
top_sched_drain_weights_seed4_ARGS  := +vectors=$(SCHED_VECTORS)/top_sched_drain_weights_seed4 +seed=104
top_sched_drain_weights_seed4_DEPS  := $(SCHED_VECTORS)/top_sched_drain_weights_seed4/program.txt

# weights 1 and 3
TESTS += top_sched_drain_weights_w3
top_sched_drain_weights_w3_FILES := dv/topfair/tb_lsh_topfair.f
top_sched_drain_weights_w3_TOP   := tb_lsh_topfair
top_sched_drain_weights_w3_ARGS  := +vectors=$(SCHED_VECTORS)/top_sched_drain_weights_w3 +seed=105
top_sched_drain_weights_w3_DEPS  := $(SCHED_VECTORS)/top_sched_drain_weights_w3/program.txt

# =============================================================================
# Light queue of one slot behind a backlogged queue
# =============================================================================

TESTS += top_sched_light_wait
top_sched_light_wait_FILES := dv/topfair/tb_lsh_topfair.f
top_sched_light_wait_TOP   := tb_lsh_topfair
top_sched_light_wait_ARGS  := +vectors=$(SCHED_VECTORS)/top_sched_light_wait +seed=93
top_sched_light_wait_DEPS  := $(SCHED_VECTORS)/top_sched_light_wait/program.txt

# QUANTUM at its reset value
TESTS += top_sched_light_wait_q64
top_sched_light_wait_q64_FILES := dv/topfair/tb_lsh_topfair.f
top_sched_light_wait_q64_TOP   := tb_lsh_topfair
top_sched_light_wait_q64_ARGS  := +vectors=$(SCHED_VECTORS)/top_sched_light_wait_q64 +seed=94
top_sched_light_wait_q64_DEPS  := $(SCHED_VECTORS)/top_sched_light_wait_q64/program.txt

# QUANTUM above a real capped decode
TESTS += top_sched_light_wait_q4096
top_sched_light_wait_q4096_FILES := dv/topfair/tb_lsh_topfair.f
top_sched_light_wait_q4096_TOP   := tb_lsh_topfair
top_sched_light_wait_q4096_ARGS  := +vectors=$(SCHED_VECTORS)/top_sched_light_wait_q4096 +seed=90
top_sched_light_wait_q4096_DEPS  := $(SCHED_VECTORS)/top_sched_light_wait_q4096/program.txt

# stall detection on the heavy profile (W = 1, M = 32), QUANTUM 4,096
TESTS += top_sched_light_wait_stall
top_sched_light_wait_stall_FILES := dv/topfair/tb_lsh_topfair.f
top_sched_light_wait_stall_TOP   := tb_lsh_topfair
top_sched_light_wait_stall_ARGS  := +vectors=$(SCHED_VECTORS)/top_sched_light_wait_stall +seed=95
top_sched_light_wait_stall_DEPS  := $(SCHED_VECTORS)/top_sched_light_wait_stall/program.txt

# light profile at cap 1, QUANTUM 4,096
TESTS += top_sched_light_wait_cap1
top_sched_light_wait_cap1_FILES := dv/topfair/tb_lsh_topfair.f
top_sched_light_wait_cap1_TOP   := tb_lsh_topfair
top_sched_light_wait_cap1_ARGS  := +vectors=$(SCHED_VECTORS)/top_sched_light_wait_cap1 +seed=96
top_sched_light_wait_cap1_DEPS  := $(SCHED_VECTORS)/top_sched_light_wait_cap1/program.txt

# =============================================================================
# First-pass engine
# =============================================================================

# first passes of other queues ahead of a light job of one slot
TESTS += top_fp_wait_bound
top_fp_wait_bound_FILES := dv/topfair/tb_lsh_topfair.f
top_fp_wait_bound_TOP   := tb_lsh_topfair
top_fp_wait_bound_ARGS  := +vectors=$(SCHED_VECTORS)/top_fp_wait_bound +seed=97 +first_pass
top_fp_wait_bound_DEPS  := $(SCHED_VECTORS)/top_fp_wait_bound/program.txt

# light share of first-pass engine cycles over 256 first passes, at two QUANTUM values
TESTS += top_fp_share_cycles
top_fp_share_cycles_FILES := dv/topfair/tb_lsh_topfair.f
top_fp_share_cycles_TOP   := tb_lsh_topfair
top_fp_share_cycles_ARGS  := +vectors=$(SCHED_VECTORS)/top_fp_share_cycles +seed=98 +first_pass
top_fp_share_cycles_DEPS  := $(SCHED_VECTORS)/top_fp_share_cycles/program.txt

TESTS += top_fp_share_cycles_q64
top_fp_share_cycles_q64_FILES := dv/topfair/tb_lsh_topfair.f
top_fp_share_cycles_q64_TOP   := tb_lsh_topfair
top_fp_share_cycles_q64_ARGS  := +vectors=$(SCHED_VECTORS)/top_fp_share_cycles_q64 +seed=99 +first_pass
top_fp_share_cycles_q64_DEPS  := $(SCHED_VECTORS)/top_fp_share_cycles_q64/program.txt

# first passes at the cap, weights 1 and 7, light queue of one slot
TESTS += top_fp_drain_weights
top_fp_drain_weights_FILES := dv/topfair/tb_lsh_topfair.f
top_fp_drain_weights_TOP   := tb_lsh_topfair
top_fp_drain_weights_ARGS  := +vectors=$(SCHED_VECTORS)/top_fp_drain_weights +seed=106 +first_pass
top_fp_drain_weights_DEPS  := $(SCHED_VECTORS)/top_fp_drain_weights/program.txt
