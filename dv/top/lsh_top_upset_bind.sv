// =============================================================================
// lsh_top_upset_bind.sv : binds the upset module into lsh_top
// =============================================================================

bind lsh_top lsh_top_upset u_upset (.clk(clk));
