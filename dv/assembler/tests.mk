# =============================================================================
# tests.mk : soft-read assembler tests
# =============================================================================

TESTS += assembler_random
assembler_random_FILES := dv/assembler/tb_lsh_assembler.f
assembler_random_TOP   := tb_lsh_assembler
assembler_random_ARGS  := +seed=1 +rounds=12

TESTS += assembler_long
assembler_long_FILES := dv/assembler/tb_lsh_assembler.f
assembler_long_TOP   := tb_lsh_assembler
assembler_long_ARGS  := +seed=7 +rounds=40

TESTS += assembler_duplicate
assembler_duplicate_FILES := dv/assembler/tb_lsh_assembler.f
assembler_duplicate_TOP   := tb_lsh_assembler
assembler_duplicate_ARGS  := +seed=3 +rounds=0 +duplicate_only

TESTS += assembler_short_merges
assembler_short_merges_FILES := dv/assembler/tb_lsh_assembler.f
assembler_short_merges_TOP   := tb_lsh_assembler
assembler_short_merges_ARGS  := +seed=5 +rounds=0 +short_merges_only

TESTS += assembler_short_writes
assembler_short_writes_FILES := dv/assembler/tb_lsh_assembler.f
assembler_short_writes_TOP   := tb_lsh_assembler
assembler_short_writes_ARGS  := +seed=5 +rounds=0 +short_writes_only

TESTS += assembler_neighbor
assembler_neighbor_FILES := dv/assembler/tb_lsh_assembler.f
assembler_neighbor_TOP   := tb_lsh_assembler
assembler_neighbor_ARGS  := +seed=11 +rounds=16 +neighbor_only

# short packets first, between and last in a stage, with and without a preset
TESTS += assembler_short_first
assembler_short_first_FILES := dv/assembler/tb_lsh_assembler.f
assembler_short_first_TOP   := tb_lsh_assembler
assembler_short_first_ARGS  := +seed=9 +rounds=0 +short_first_only

# copies of packets 8, 16 and 63 stages old in one slot
TESTS += assembler_late_copy
assembler_late_copy_FILES := dv/assembler/tb_lsh_assembler.f
assembler_late_copy_TOP   := tb_lsh_assembler
assembler_late_copy_ARGS  := +seed=13 +rounds=0 +late_copy_only
