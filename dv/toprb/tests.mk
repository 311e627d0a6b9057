# =============================================================================
# tests.mk : cross-die rebuild tests of the top level
# =============================================================================

# The rebuild tests run on the shared top-level builds with vectors of their own
RB_VECTORS := $(BUILD)/vectors/toprb

$(RB_VECTORS)/%/program.txt: dv/model/lsh_rb_tests.py dv/model/lsh_top_tests.py dv/model/lsh_system.py \
                             dv/model/lsh_code.py dv/model/lsh_decoder.py dv/model/lsh_bf.py \
                             dv/model/lsh_coupling.py dv/tests/cases/code_table.hex
	$(PYTHON) dv/model/lsh_rb_tests.py $* $(@D)

# =============================================================================
# CI set
# =============================================================================

# rebuilds over the wear sets of use case 1, stripes of 3 to 16 entries
TESTS += top_rb_wear
top_rb_wear_FILES := dv/top/tb_lsh_top.f
top_rb_wear_TOP   := tb_lsh_top
top_rb_wear_ARGS  := +vectors=$(RB_VECTORS)/top_rb_wear +seed=81
top_rb_wear_DEPS  := $(RB_VECTORS)/top_rb_wear/program.txt

# member failures, miscorrected members and the parity rule of either N
TESTS += top_rb_outcomes
top_rb_outcomes_FILES := dv/top/tb_lsh_top.f
top_rb_outcomes_TOP   := tb_lsh_top
top_rb_outcomes_ARGS  := +vectors=$(RB_VECTORS)/top_rb_outcomes +seed=82
top_rb_outcomes_DEPS  := $(RB_VECTORS)/top_rb_outcomes/program.txt

# every map that breaks a rule, and entries that must be ignored
TESTS += top_rb_maps
top_rb_maps_FILES := dv/top/tb_lsh_top.f
top_rb_maps_TOP   := tb_lsh_top
# a watchdog of four times the test's length, so that a hang of the map check
# ends within minutes
top_rb_maps_ARGS  := +vectors=$(RB_VECTORS)/top_rb_maps +seed=83 +watchdog=400000
top_rb_maps_DEPS  := $(RB_VECTORS)/top_rb_maps/program.txt

# member walks through soft stages, neighbor stages and a shared cache entry
TESTS += top_rb_members
top_rb_members_FILES := dv/top/tb_lsh_top.f
top_rb_members_TOP   := tb_lsh_top
top_rb_members_ARGS  := +vectors=$(RB_VECTORS)/top_rb_members +seed=84
top_rb_members_DEPS  := $(RB_VECTORS)/top_rb_members/program.txt

# =============================================================================
# Long runs, with LONG=1
# =============================================================================

ifdef LONG
# every stripe size from 3 to 16 in four phases
TESTS += top_rb_wear_long
top_rb_wear_long_FILES := dv/top/tb_lsh_top.f
top_rb_wear_long_TOP   := tb_lsh_top
top_rb_wear_long_ARGS  := +vectors=$(RB_VECTORS)/top_rb_wear_long +seed=85 +watchdog=20000000
top_rb_wear_long_DEPS  := $(RB_VECTORS)/top_rb_wear_long/program.txt
endif
