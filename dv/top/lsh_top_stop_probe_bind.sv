// =============================================================================
// lsh_top_stop_probe_bind.sv : binds the stop probe into the scheduler
// =============================================================================

bind lsh_sched lsh_top_stop_probe u_stop_probe (
    .clk                        (clk),
    .sched_retry_admit_valid    (sched_retry_admit_valid),
    .sched_retry_admit          (sched_retry_admit),
    .dispatch_fire              (dispatch_fire),
    .pop_slot                   (pop_slot),
    .fp_dispatch_fire           (u_fp.dispatch_fire),
    .fp_pop_slot                (u_fp.pop_slot),
    .sched_engine_dispatch_valid(sched_engine_dispatch_valid),
    .engine_sched_dispatch_ready(engine_sched_dispatch_ready),
    .sched_engine_dispatch      (sched_engine_dispatch),
    .sched_bf_dispatch_valid    (sched_bf_dispatch_valid),
    .bf_sched_dispatch_ready    (bf_sched_dispatch_ready),
    .sched_bf_dispatch          (sched_bf_dispatch),
    .retry_sched_stop_valid     (retry_sched_stop_valid),
    .retry_sched_stop_slot      (retry_sched_stop_slot)
);
