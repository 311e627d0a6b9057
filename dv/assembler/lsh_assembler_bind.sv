// =============================================================================
// lsh_assembler_bind.sv : soft-read assembler checker binding
// =============================================================================

bind lsh_assembler lsh_assembler_checker u_checker (.*);
