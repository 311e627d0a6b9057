-f rtl/common/common.f
-f rtl/macros/macros_sim.f
-f rtl/intake/intake.f
rtl/intake/lsh_intake_checker.sv
dv/intake/lsh_intake_bind.sv
dv/intake/tb_intake.sv
