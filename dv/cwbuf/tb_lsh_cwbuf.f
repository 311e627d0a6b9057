-f rtl/common/common.f
-f rtl/macros/macros_sim.f
-f rtl/cwbuf/cwbuf.f
rtl/cwbuf/lsh_cwbuf_checker.sv
dv/cwbuf/lsh_cwbuf_bind.sv
dv/cwbuf/tb_lsh_cwbuf.sv
