# =============================================================================
# tests.mk : rebuild stops, faults, grants, tables and latency
# =============================================================================

RBEV_VECTORS := $(BUILD)/vectors/toprbev
RBEV_MODEL   := dv/model/lsh_rb_event_tests.py dv/model/lsh_rb_tests.py dv/model/lsh_top_tests.py \
                dv/model/lsh_system.py dv/model/lsh_code.py dv/model/lsh_decoder.py dv/model/lsh_bf.py \
                dv/model/lsh_coupling.py dv/tests/cases/code_table.hex

$(RBEV_VECTORS)/%/program.txt: $(RBEV_MODEL)
	$(PYTHON) dv/model/lsh_rb_event_tests.py $* $(@D)

# =============================================================================
# CI set
# =============================================================================

# grant order over queues and slots, and the wait bound
TESTS += top_rb_grant
top_rb_grant_FILES := dv/toprbev/tb_lsh_toprbev.f
top_rb_grant_TOP   := tb_lsh_top
top_rb_grant_ARGS  := +vectors=$(RBEV_VECTORS)/top_rb_grant +seed=91
top_rb_grant_DEPS  := $(RBEV_VECTORS)/top_rb_grant/program.txt

# abort and watchdog of waiting jobs and of the owner, REBUILD_WDOG
TESTS += top_rb_stops
top_rb_stops_FILES := dv/toprbev/tb_lsh_toprbev.f
top_rb_stops_TOP   := tb_lsh_top
top_rb_stops_ARGS  := +vectors=$(RBEV_VECTORS)/top_rb_stops +seed=92
top_rb_stops_DEPS  := $(RBEV_VECTORS)/top_rb_stops/program.txt

# accumulator parity and control upsets, once, twice and in the final write
TESTS += top_rb_faults
top_rb_faults_FILES := dv/toprbev/tb_lsh_toprbev.f
top_rb_faults_TOP   := tb_lsh_top
top_rb_faults_ARGS  := +vectors=$(RBEV_VECTORS)/top_rb_faults +seed=93
top_rb_faults_DEPS  := $(RBEV_VECTORS)/top_rb_faults/program.txt

# COMMIT while a rebuild runs, and a waiting job's queue disabled
TESTS += top_rb_tables
top_rb_tables_FILES := dv/toprbev/tb_lsh_toprbev.f
top_rb_tables_TOP   := tb_lsh_top
top_rb_tables_ARGS  := +vectors=$(RBEV_VECTORS)/top_rb_tables +seed=94
top_rb_tables_DEPS  := $(RBEV_VECTORS)/top_rb_tables/program.txt

# rebuild latency of stripes of 4, 8 and 16 entries
TESTS += top_rb_latency
top_rb_latency_FILES := dv/toprbev/tb_lsh_toprbev.f
top_rb_latency_TOP   := tb_lsh_top
top_rb_latency_ARGS  := +vectors=$(RBEV_VECTORS)/top_rb_latency +seed=95
top_rb_latency_DEPS  := $(RBEV_VECTORS)/top_rb_latency/program.txt
