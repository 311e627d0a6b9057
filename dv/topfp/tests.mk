# =============================================================================
# tests.mk : first-pass throughput and fairness tests
# =============================================================================

FP_PERF_VECTORS := $(BUILD)/vectors/topfp
FP_PERF_MODEL   := dv/model/lsh_fp_perf_tests.py dv/model/lsh_fair_tests.py \
                   dv/model/lsh_top_tests.py dv/model/lsh_system.py dv/model/lsh_code.py \
                   dv/model/lsh_decoder.py dv/model/lsh_bf.py dv/tests/cases/code_table.hex

$(FP_PERF_VECTORS)/%/program.txt: $(FP_PERF_MODEL)
	$(PYTHON) dv/model/lsh_fp_perf_tests.py $* $(@D)

# =============================================================================
# CI set
# =============================================================================

# first-pass jobs only, at a mean of three first-pass iterations
TESTS += top_fp_throughput
top_fp_throughput_FILES := dv/top/tb_lsh_top.f
top_fp_throughput_TOP   := tb_lsh_top
top_fp_throughput_ARGS  := +vectors=$(FP_PERF_VECTORS)/top_fp_throughput +seed=71
top_fp_throughput_DEPS  := $(FP_PERF_VECTORS)/top_fp_throughput/program.txt

# use-case-3 soft jobs with as many first-pass jobs at the same time
TESTS += top_fp_mixed_throughput
top_fp_mixed_throughput_FILES := dv/top/tb_lsh_top.f
top_fp_mixed_throughput_TOP   := tb_lsh_top
top_fp_mixed_throughput_ARGS  := +vectors=$(FP_PERF_VECTORS)/top_fp_mixed_throughput +seed=72
top_fp_mixed_throughput_DEPS  := $(FP_PERF_VECTORS)/top_fp_mixed_throughput/program.txt

# first-pass engine share and light-queue latency, two windows of 256 decodes
TESTS += top_fp_fairness
top_fp_fairness_FILES := dv/topfair/tb_lsh_topfair.f
top_fp_fairness_TOP   := tb_lsh_topfair
top_fp_fairness_ARGS  := +vectors=$(FP_PERF_VECTORS)/top_fp_fairness +seed=73 +first_pass
top_fp_fairness_DEPS  := $(FP_PERF_VECTORS)/top_fp_fairness/program.txt

# =============================================================================
# Long runs, with LONG=1
# =============================================================================

ifdef LONG
TESTS += top_fp_throughput_long
top_fp_throughput_long_FILES := dv/top/tb_lsh_top.f
top_fp_throughput_long_TOP   := tb_lsh_top
top_fp_throughput_long_ARGS  := +vectors=$(FP_PERF_VECTORS)/top_fp_throughput_long +seed=74 +watchdog=20000000
top_fp_throughput_long_DEPS  := $(FP_PERF_VECTORS)/top_fp_throughput_long/program.txt

TESTS += top_fp_mixed_throughput_long
top_fp_mixed_throughput_long_FILES := dv/top/tb_lsh_top.f
top_fp_mixed_throughput_long_TOP   := tb_lsh_top
top_fp_mixed_throughput_long_ARGS  := +vectors=$(FP_PERF_VECTORS)/top_fp_mixed_throughput_long +seed=75 +watchdog=20000000
top_fp_mixed_throughput_long_DEPS  := $(FP_PERF_VECTORS)/top_fp_mixed_throughput_long/program.txt

TESTS += top_fp_fairness_long
top_fp_fairness_long_FILES := dv/topfair/tb_lsh_topfair.f
top_fp_fairness_long_TOP   := tb_lsh_topfair
top_fp_fairness_long_ARGS  := +vectors=$(FP_PERF_VECTORS)/top_fp_fairness_long +seed=76 +first_pass +watchdog=20000000
top_fp_fairness_long_DEPS  := $(FP_PERF_VECTORS)/top_fp_fairness_long/program.txt
endif
