-f dv/top/tb_lsh_top.f
dv/topfair/tb_lsh_topfair.sv
