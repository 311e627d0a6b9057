# =============================================================================
# tests.mk : engine share and light-queue latency tests
# =============================================================================

FAIR_VECTORS := $(BUILD)/vectors/topfair
FAIR_MODEL   := dv/model/lsh_fair_tests.py dv/model/lsh_top_tests.py dv/model/lsh_system.py \
                dv/model/lsh_code.py dv/model/lsh_decoder.py dv/tests/cases/code_table.hex

$(FAIR_VECTORS)/%/program.txt: $(FAIR_MODEL)
	$(PYTHON) dv/model/lsh_fair_tests.py $* $(@D)

# =============================================================================
# CI set
# =============================================================================

# two windows of 256 decodes after 48 of warm-up
TESTS += top_fairness
top_fairness_FILES := dv/topfair/tb_lsh_topfair.f
top_fairness_TOP   := tb_lsh_topfair
top_fairness_ARGS  := +vectors=$(FAIR_VECTORS)/top_fairness +seed=41
top_fairness_DEPS  := $(FAIR_VECTORS)/top_fairness/program.txt

# =============================================================================
# Long runs, with LONG=1
# =============================================================================

ifdef LONG
TESTS += top_fairness_long
top_fairness_long_FILES := dv/topfair/tb_lsh_topfair.f
top_fairness_long_TOP   := tb_lsh_topfair
top_fairness_long_ARGS  := +vectors=$(FAIR_VECTORS)/top_fairness_long +seed=42 +watchdog=20000000
top_fairness_long_DEPS  := $(FAIR_VECTORS)/top_fairness_long/program.txt
endif

# =============================================================================
# Stall detection on for the heavy queue's profile
# =============================================================================

TESTS += top_fairness_stall
top_fairness_stall_FILES := dv/topfair/tb_lsh_topfair.f
top_fairness_stall_TOP   := tb_lsh_topfair
top_fairness_stall_ARGS  := +vectors=$(FAIR_VECTORS)/top_fairness_stall +seed=43
top_fairness_stall_DEPS  := $(FAIR_VECTORS)/top_fairness_stall/program.txt

# =============================================================================
# Every heavy job rebuilt from its stripe after its walk fails
# =============================================================================

TESTS += top_rb_fairness
top_rb_fairness_FILES := dv/topfair/tb_lsh_topfair.f
top_rb_fairness_TOP   := tb_lsh_topfair
top_rb_fairness_ARGS  := +vectors=$(FAIR_VECTORS)/top_rb_fairness +seed=44 +rebuild
top_rb_fairness_DEPS  := $(FAIR_VECTORS)/top_rb_fairness/program.txt
