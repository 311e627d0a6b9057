// =============================================================================
// lsh_topcfg_bind.sv : binds the port checker into lsh_top
// =============================================================================

bind lsh_top lsh_top_checker u_top_checker (.*);
