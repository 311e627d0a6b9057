-f rtl/common/common.f
-f rtl/macros/macros_sim.f
rtl/sched/lsh_sched_rr.sv
rtl/retry/lsh_retry_pkg.sv
rtl/retry/lsh_retry_issue.sv
dv/sched_retry/tb_retry_pacing.sv
