# =============================================================================
# tests.mk : configuration, abort and upset tests of the top level
# =============================================================================

CFG_VECTORS := $(BUILD)/vectors/topcfg
CFG_MODEL   := dv/model/lsh_cfg_tests.py dv/model/lsh_top_tests.py dv/model/lsh_system.py \
               dv/model/lsh_code.py dv/model/lsh_decoder.py dv/tests/cases/code_table.hex \
               dv/tests/cases/stall_codewords.txt

$(CFG_VECTORS)/%/program.txt: $(CFG_MODEL)
	$(PYTHON) dv/model/lsh_cfg_tests.py $* $(@D)

TESTS += top_disable_in_flight
top_disable_in_flight_FILES := dv/topcfg/tb_lsh_topcfg.f
top_disable_in_flight_TOP   := tb_lsh_topcfg
top_disable_in_flight_ARGS  := +vectors=$(CFG_VECTORS)/top_disable_in_flight +seed=41
top_disable_in_flight_DEPS  := $(CFG_VECTORS)/top_disable_in_flight/program.txt

TESTS += top_commit_idle
top_commit_idle_FILES := dv/topcfg/tb_lsh_topcfg.f
top_commit_idle_TOP   := tb_lsh_topcfg
top_commit_idle_ARGS  := +vectors=$(CFG_VECTORS)/top_commit_idle +seed=42
top_commit_idle_DEPS  := $(CFG_VECTORS)/top_commit_idle/program.txt

TESTS += top_tables_under_traffic
top_tables_under_traffic_FILES := dv/topcfg/tb_lsh_topcfg.f
top_tables_under_traffic_TOP   := tb_lsh_topcfg
top_tables_under_traffic_ARGS  := +vectors=$(CFG_VECTORS)/top_tables_under_traffic +seed=43
top_tables_under_traffic_DEPS  := $(CFG_VECTORS)/top_tables_under_traffic/program.txt

TESTS += top_reset_first_cycle
top_reset_first_cycle_FILES := dv/topcfg/tb_lsh_topcfg.f
top_reset_first_cycle_TOP   := tb_lsh_topcfg
top_reset_first_cycle_ARGS  := +vectors=$(CFG_VECTORS)/top_reset_first_cycle +seed=44
top_reset_first_cycle_DEPS  := $(CFG_VECTORS)/top_reset_first_cycle/program.txt

TESTS += top_abort_queue
top_abort_queue_FILES := dv/topcfg/tb_lsh_topcfg.f
top_abort_queue_TOP   := tb_lsh_topcfg
top_abort_queue_ARGS  := +vectors=$(CFG_VECTORS)/top_abort_queue +seed=45
top_abort_queue_DEPS  := $(CFG_VECTORS)/top_abort_queue/program.txt

TESTS += top_ctrl_upset
top_ctrl_upset_FILES := dv/topcfg/tb_lsh_topcfg.f
top_ctrl_upset_TOP   := tb_lsh_topcfg
top_ctrl_upset_ARGS  := +vectors=$(CFG_VECTORS)/top_ctrl_upset +seed=46
top_ctrl_upset_DEPS  := $(CFG_VECTORS)/top_ctrl_upset/program.txt

# stall fields moved between off and on at each COMMIT under traffic
TESTS += topcfg_stall_rewrite
topcfg_stall_rewrite_FILES := dv/topcfg/tb_lsh_topcfg.f
topcfg_stall_rewrite_TOP   := tb_lsh_topcfg
topcfg_stall_rewrite_ARGS  := +vectors=$(CFG_VECTORS)/topcfg_stall_rewrite +seed=47
topcfg_stall_rewrite_DEPS  := $(CFG_VECTORS)/topcfg_stall_rewrite/program.txt

# aborts, watchdog expiries and decode upsets across a pending stall
TESTS += topcfg_stall_events
topcfg_stall_events_FILES := dv/topcfg/tb_lsh_topcfg.f
topcfg_stall_events_TOP   := tb_lsh_topcfg
topcfg_stall_events_ARGS  := +vectors=$(CFG_VECTORS)/topcfg_stall_events +seed=48
topcfg_stall_events_DEPS  := $(CFG_VECTORS)/topcfg_stall_events/program.txt
