-f rtl/common/common.f
-f rtl/macros/macros_sim.f
-f rtl/engine/engine.f
-f dv/common/common_checkers.f
rtl/engine/lsh_engine_checker.sv
rtl/engine/lsh_dec_interlock_checker.sv
rtl/engine/lsh_dec_update_checker.sv
rtl/engine/lsh_dec_stop_checker.sv
dv/engine/lsh_engine_bind.sv
dv/engine/lsh_dec_stop_bind.sv
-f dv/coverage/engine_cover.f
dv/engine/tb_lsh_engine.sv
