# =============================================================================
# tests.mk : register block tests
# =============================================================================

TESTS += regs_map
regs_map_FILES := dv/regs/regs_map.f
regs_map_TOP   := tb_regs_map
regs_map_ARGS  := +seed=1

# WEIGHT and QUANTUM writes out of range are refused and change nothing
TESTS += regs_sched_ranges
regs_sched_ranges_FILES := dv/regs/regs_map.f
regs_sched_ranges_TOP   := tb_regs_map
regs_sched_ranges_ARGS  := +seed=1 +ranges
