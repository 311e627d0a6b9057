-f rtl/common/common.f
-f rtl/regs/regs.f
rtl/regs/lsh_regs_checker.sv
dv/regs/lsh_regs_bind.sv
dv/regs/tb_regs_map.sv
