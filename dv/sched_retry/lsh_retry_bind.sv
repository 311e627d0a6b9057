// =============================================================================
// lsh_retry_bind.sv : binds the retry sequencer checkers
// =============================================================================

bind lsh_retry lsh_retry_checker u_lsh_retry_checker (.*);
bind lsh_retry lsh_retry_rebuild_checker u_lsh_retry_rebuild_checker (.*);
