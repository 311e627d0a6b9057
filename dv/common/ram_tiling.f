-f rtl/common/common.f
-f rtl/macros/macros_sim.f
-f dv/common/common_checkers.f
dv/common/ram_1rw_harness.sv
dv/common/ram_1r1w_harness.sv
dv/common/tb_ram_tiling.sv
