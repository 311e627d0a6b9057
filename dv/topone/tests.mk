# =============================================================================
# tests.mk : top-level tests with one engine built
# =============================================================================

ONE_VECTORS := $(BUILD)/vectors/topone
ONE_MODEL   := dv/model/lsh_one_engine_tests.py dv/model/lsh_fair_tests.py \
               dv/model/lsh_top_tests.py dv/model/lsh_system.py dv/model/lsh_code.py \
               dv/model/lsh_decoder.py dv/tests/cases/code_table.hex

$(ONE_VECTORS)/%/program.txt: $(ONE_MODEL)
	$(PYTHON) dv/model/lsh_one_engine_tests.py $* $(@D)

# =============================================================================
# CI set
# =============================================================================

# use-case-1 mix of 64 jobs, none of them on the engine left out
TESTS += top_one_engine
top_one_engine_FILES := dv/topone/tb_lsh_topone.f
top_one_engine_TOP   := tb_lsh_topone
top_one_engine_ARGS  := +vectors=$(ONE_VECTORS)/top_one_engine +seed=61
top_one_engine_DEPS  := $(ONE_VECTORS)/top_one_engine/program.txt

# two windows of 256 decodes after 48 of warm-up, limits from the weights and the cap
TESTS += top_one_engine_fairness
top_one_engine_fairness_FILES := dv/topone/tb_lsh_toponefair.f
top_one_engine_fairness_TOP   := tb_lsh_toponefair
top_one_engine_fairness_ARGS  := +vectors=$(ONE_VECTORS)/top_one_engine_fairness +seed=62
top_one_engine_fairness_DEPS  := $(ONE_VECTORS)/top_one_engine_fairness/program.txt
