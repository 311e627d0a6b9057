// =============================================================================
// lsh_regs_bind.sv : binds the register block checker
// =============================================================================

bind lsh_regs lsh_regs_checker u_lsh_regs_checker (.*);
