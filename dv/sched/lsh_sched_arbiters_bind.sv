// =============================================================================
// lsh_sched_arbiters_bind.sv : binds the deficit and first-pass list checkers
// =============================================================================

bind lsh_sched_wdrr lsh_sched_wdrr_checker #(
    .NUM_ENGINES(NUM_ENGINES),
    .ITER_CYCLES(ITER_CYCLES),
    .FILL_CYCLES(FILL_CYCLES),
    .DEFICIT_W  (DEFICIT_W)
) u_lsh_sched_wdrr_checker (.*);
bind lsh_sched_fp lsh_sched_fp_checker u_lsh_sched_fp_checker (.*);
bind lsh_sched_fp_wdrr lsh_sched_fp_wdrr_checker #(
    .DEFICIT_W(DEFICIT_W),
    .HELD_MAX (HELD_MAX)
) u_lsh_sched_fp_wdrr_checker (.*);
