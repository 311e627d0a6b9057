rtl/cwbuf/lsh_cwbuf_lane.sv
rtl/cwbuf/lsh_cwbuf_hold.sv
rtl/cwbuf/lsh_cwbuf.sv
