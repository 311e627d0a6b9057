-f rtl/bf/bf.f
-f rtl/macros/macros_sim.f
-f dv/common/common_checkers.f
rtl/bf/lsh_bf_checker.sv
dv/bf/lsh_bf_bind.sv
dv/bf/tb_lsh_bf.sv
