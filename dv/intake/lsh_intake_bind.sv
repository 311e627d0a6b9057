// =============================================================================
// lsh_intake_bind.sv : binds the intake checker
// =============================================================================

bind lsh_intake lsh_intake_checker u_lsh_intake_checker (.*);
