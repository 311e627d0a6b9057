rtl/common/lsh_pkg.sv
rtl/engine/lsh_dec_pkg.sv
rtl/engine/lsh_dec_stop.sv
rtl/engine/lsh_dec_stop_checker.sv
dv/engine/lsh_dec_stop_bind.sv
dv/coverage/lsh_engine_cover.sv
dv/engine/tb_lsh_dec_stop.sv
