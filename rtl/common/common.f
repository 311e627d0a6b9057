rtl/common/lsh_pkg.sv
rtl/common/lsh_reset_sync.sv
rtl/common/lsh_fsm_check.sv
rtl/common/lsh_ram_1rw.sv
rtl/common/lsh_ram_1r1w.sv
rtl/common/lsh_dup_ptrs.sv
rtl/common/lsh_fifo_dup.sv
