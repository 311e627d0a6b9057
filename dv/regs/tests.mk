# =============================================================================
# tests.mk : register block tests
# =============================================================================

TESTS += regs_map
regs_map_FILES := dv/regs/regs_map.f
regs_map_TOP   := tb_regs_map
regs_map_ARGS  := +seed=1
