-f rtl/common/common.f
-f rtl/macros/macros_sim.f
-f rtl/assembler/assembler.f
-f rtl/cwbuf/cwbuf.f
rtl/assembler/lsh_assembler_checker.sv
rtl/cwbuf/lsh_cwbuf_checker.sv
dv/assembler/lsh_assembler_bind.sv
dv/cwbuf/lsh_cwbuf_bind.sv
dv/assembler/tb_lsh_assembler.sv
