-f rtl/common/common.f
-f rtl/macros/macros_sim.f
-f rtl/sched/sched.f
rtl/sched/lsh_sched_checker.sv
rtl/sched/lsh_sched_wdrr_checker.sv
rtl/sched/lsh_sched_fp_checker.sv
rtl/sched/lsh_sched_fp_wdrr_checker.sv
dv/sched/lsh_sched_bind.sv
dv/sched/lsh_sched_arbiters_bind.sv
dv/sched/tb_lsh_sched.sv
