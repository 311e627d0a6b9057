// =============================================================================
// lsh_retry_bind.sv : binds the retry sequencer checker
// =============================================================================

bind lsh_retry lsh_retry_checker u_lsh_retry_checker (.*);
