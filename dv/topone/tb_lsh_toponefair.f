+define+LSH_TB_ENGINES_BUILT=1
-f dv/top/tb_lsh_top.f
dv/topfair/tb_lsh_topfair.sv
dv/topone/lsh_absent_engine_monitor.sv
dv/topone/tb_lsh_toponefair.sv
