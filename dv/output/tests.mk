# =============================================================================
# tests.mk : output unit tests
# =============================================================================

TESTS += output_crc
output_crc_FILES := dv/output/tb_lsh_crc32c.f
output_crc_TOP   := tb_lsh_crc32c
output_crc_ARGS  := +seed=1

TESTS += output_unit
output_unit_FILES := dv/output/tb_lsh_output.f
output_unit_TOP   := tb_lsh_output
output_unit_ARGS  := +seed=1

TESTS += output_unload_restart
output_unload_restart_FILES := dv/output/tb_lsh_unload_output.f
output_unload_restart_TOP   := tb_lsh_unload_output
output_unload_restart_ARGS  := +seed=1

TESTS += output_rebuild
output_rebuild_FILES := dv/output/tb_lsh_output_rebuild.f
output_rebuild_TOP   := tb_lsh_output_rebuild
output_rebuild_ARGS  := +seed=1

TESTS += output_rebuild_seed2
output_rebuild_seed2_FILES := dv/output/tb_lsh_output_rebuild.f
output_rebuild_seed2_TOP   := tb_lsh_output_rebuild
output_rebuild_seed2_ARGS  := +seed=2
