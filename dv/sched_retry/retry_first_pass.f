-f rtl/common/common.f
-f rtl/macros/macros_sim.f
rtl/sched/lsh_sched_rr.sv
-f rtl/retry/retry.f
rtl/retry/lsh_retry_checker.sv
rtl/retry/lsh_retry_rebuild_checker.sv
dv/sched_retry/lsh_retry_bind.sv
rtl/retry/lsh_retry_stripe_checker.sv
dv/retry_stripe/lsh_retry_stripe_bind.sv
dv/sched_retry/tb_retry_first_pass.sv
