rtl/cwbuf/lsh_cwbuf.sv
