rtl/common/lsh_dup_ptrs_checker.sv
rtl/common/lsh_fifo_dup_checker.sv
rtl/common/lsh_ram_1rw_checker.sv
rtl/common/lsh_ram_1r1w_checker.sv
dv/common/lsh_common_bind.sv
