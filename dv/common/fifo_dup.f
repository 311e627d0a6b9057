-f rtl/common/common.f
-f rtl/macros/macros_sim.f
-f dv/common/common_checkers.f
dv/common/fifo_dup_harness.sv
dv/common/tb_fifo_dup.sv
