dv/coverage/lsh_engine_cover.sv
dv/coverage/lsh_engine_cover_bind.sv
