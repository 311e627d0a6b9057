// =============================================================================
// lsh_sched_retry_bind.sv : binds the scheduler and retry checkers
// =============================================================================

bind lsh_sched lsh_sched_checker #(.NUM_ENGINES(NUM_ENGINES)) u_lsh_sched_checker (.*);
bind lsh_retry lsh_retry_checker u_lsh_retry_checker (.*);
bind lsh_retry lsh_retry_rebuild_checker u_lsh_retry_rebuild_checker (.*);
