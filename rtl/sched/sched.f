rtl/sched/lsh_sched_rr.sv
rtl/sched/lsh_sched_wdrr.sv
rtl/sched/lsh_sched_revoke.sv
rtl/sched/lsh_sched_fp_wdrr.sv
rtl/sched/lsh_sched_fp.sv
rtl/sched/lsh_sched_lists.sv
rtl/sched/lsh_sched_engines.sv
rtl/sched/lsh_sched.sv
