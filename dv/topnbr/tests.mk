# =============================================================================
# tests.mk : neighbor-stage tests of the top level
# =============================================================================

# The top_nbr tests run on the shared top-level builds, and lsh_top_tests.py
# writes their vectors. The upset test writes its own, for the upset build.
NBR_UPSET_VECTORS := $(BUILD)/vectors/topnbr

$(NBR_UPSET_VECTORS)/%/program.txt: dv/model/lsh_nbr_tests.py dv/model/lsh_coupling.py \
                                     dv/model/lsh_upset_tests.py dv/model/lsh_top_tests.py \
                                     dv/model/lsh_system.py dv/model/lsh_code.py dv/model/lsh_decoder.py \
                                     dv/model/lsh_bf.py dv/tests/cases/code_table.hex rtl/retry/lsh_retry_pkg.sv
	$(PYTHON) dv/model/lsh_nbr_tests.py $* $(@D)

# =============================================================================
# CI set
# =============================================================================

# neighbor packet first, last, between, repeated, late and in place of a victim
TESTS += top_nbr_packets
top_nbr_packets_FILES := dv/top/tb_lsh_top.f
top_nbr_packets_TOP   := tb_lsh_top
top_nbr_packets_ARGS  := +vectors=$(TOP_VECTORS)/top_nbr_packets +seed=71
top_nbr_packets_DEPS  := $(TOP_VECTORS)/top_nbr_packets/program.txt

# no aggressor by noagg and at both ends of the block, shared aggressor pages
TESTS += top_nbr_pages
top_nbr_pages_FILES := dv/top/tb_lsh_top.f
top_nbr_pages_TOP   := tb_lsh_top
top_nbr_pages_ARGS  := +vectors=$(TOP_VECTORS)/top_nbr_pages +seed=72
top_nbr_pages_DEPS  := $(TOP_VECTORS)/top_nbr_pages/program.txt

# abort, watchdog, malformed packets and buffer parity in neighbor stages
TESTS += top_nbr_events
top_nbr_events_FILES := dv/top/tb_lsh_top_inject.f
top_nbr_events_TOP   := tb_lsh_top
top_nbr_events_ARGS  := +vectors=$(TOP_VECTORS)/top_nbr_events +seed=73
top_nbr_events_DEPS  := $(TOP_VECTORS)/top_nbr_events/program.txt

# slot phase and stage-issue upsets with a neighbor read out
TESTS += top_nbr_upsets
top_nbr_upsets_FILES := dv/top/tb_lsh_top_upset.f
top_nbr_upsets_TOP   := tb_lsh_top
top_nbr_upsets_ARGS  := +vectors=$(TOP_VECTORS)/top_nbr_upsets +seed=74
top_nbr_upsets_DEPS  := $(TOP_VECTORS)/top_nbr_upsets/program.txt

# refused RETRY words and stages moved between plain and neighbor at each COMMIT
TESTS += top_nbr_tables
top_nbr_tables_FILES := dv/top/tb_lsh_top.f
top_nbr_tables_TOP   := tb_lsh_top
top_nbr_tables_ARGS  := +vectors=$(TOP_VECTORS)/top_nbr_tables +seed=75
top_nbr_tables_DEPS  := $(TOP_VECTORS)/top_nbr_tables/program.txt

# history-cache entries after neighbor-stage successes
TESTS += top_nbr_history
top_nbr_history_FILES := dv/top/tb_lsh_top.f
top_nbr_history_TOP   := tb_lsh_top
top_nbr_history_ARGS  := +vectors=$(TOP_VECTORS)/top_nbr_history +seed=76
top_nbr_history_DEPS  := $(TOP_VECTORS)/top_nbr_history/program.txt

# soft workload with a quarter of its decodes on neighbor stages
TESTS += top_nbr_throughput
top_nbr_throughput_FILES := dv/top/tb_lsh_top.f
top_nbr_throughput_TOP   := tb_lsh_top
top_nbr_throughput_ARGS  := +vectors=$(TOP_VECTORS)/top_nbr_throughput +seed=77
top_nbr_throughput_DEPS  := $(TOP_VECTORS)/top_nbr_throughput/program.txt

# retry slot and assembler upsets aimed at neighbor reads, in the control-upset build
TESTS += topnbr_upset
topnbr_upset_FILES := dv/topupset/tb_lsh_topupset.f
topnbr_upset_TOP   := tb_lsh_top
topnbr_upset_ARGS  := +vectors=$(NBR_UPSET_VECTORS)/topnbr_upset +seed=78 +watchdog=1500000
topnbr_upset_DEPS  := $(NBR_UPSET_VECTORS)/topnbr_upset/program.txt

# slot phases and stage-issue states upset in neighbor stages, under traffic
TESTS += topnbr_phases
topnbr_phases_FILES := dv/topupset/tb_lsh_topupset.f
topnbr_phases_TOP   := tb_lsh_top
topnbr_phases_ARGS  := +vectors=$(NBR_UPSET_VECTORS)/topnbr_phases +seed=79 +watchdog=1500000 +neighbor_phases
topnbr_phases_DEPS  := $(NBR_UPSET_VECTORS)/topnbr_phases/program.txt
