-f dv/coverage/engine_cover.f
dv/top/lsh_top_cover.sv
dv/top/lsh_top_cover_bind.sv
