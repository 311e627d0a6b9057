# =============================================================================
# tests.mk : unit tests of the common cells
# =============================================================================

TESTS += fifo_dup
fifo_dup_FILES := dv/common/fifo_dup.f
fifo_dup_TOP   := tb_fifo_dup
fifo_dup_ARGS  := +seed=1

TESTS += fifo_dup_seed2
fifo_dup_seed2_FILES := dv/common/fifo_dup.f
fifo_dup_seed2_TOP   := tb_fifo_dup
fifo_dup_seed2_ARGS  := +seed=2

TESTS += fifo_dup_seed3
fifo_dup_seed3_FILES := dv/common/fifo_dup.f
fifo_dup_seed3_TOP   := tb_fifo_dup
fifo_dup_seed3_ARGS  := +seed=3

TESTS += ram_tiling
ram_tiling_FILES := dv/common/ram_tiling.f
ram_tiling_TOP   := tb_ram_tiling
ram_tiling_ARGS  := +seed=1

TESTS += ram_tiling_seed2
ram_tiling_seed2_FILES := dv/common/ram_tiling.f
ram_tiling_seed2_TOP   := tb_ram_tiling
ram_tiling_seed2_ARGS  := +seed=2

TESTS += common_cells
common_cells_FILES := dv/common/common_cells.f
common_cells_TOP   := tb_common_cells
