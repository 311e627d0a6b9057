rtl/engine/lsh_dec_pkg.sv
rtl/engine/lsh_dec_tables.sv
rtl/engine/lsh_dec_fetch.sv
rtl/engine/lsh_dec_interlock.sv
rtl/engine/lsh_dec_shifter.sv
rtl/engine/lsh_dec_popcount.sv
rtl/engine/lsh_dec_cnu.sv
rtl/engine/lsh_dec_update.sv
rtl/engine/lsh_dec_records.sv
rtl/engine/lsh_dec_datapath.sv
rtl/engine/lsh_dec_stop.sv
rtl/engine/lsh_dec_ctrl.sv
rtl/engine/lsh_dec_unload.sv
rtl/engine/lsh_llrmap.sv
rtl/engine/lsh_engine.sv
