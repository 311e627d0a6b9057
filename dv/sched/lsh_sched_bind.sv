// =============================================================================
// lsh_sched_bind.sv : binds the scheduler checker
// =============================================================================

bind lsh_sched lsh_sched_checker #(.NUM_ENGINES(NUM_ENGINES)) u_lsh_sched_checker (.*);
