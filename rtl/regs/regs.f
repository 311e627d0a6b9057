rtl/regs/lsh_regs_errlog.sv
rtl/regs/lsh_regs_counters.sv
rtl/regs/lsh_regs_window.sv
rtl/regs/lsh_regs_axil.sv
rtl/regs/lsh_regs.sv
