// =============================================================================
// lsh_cwbuf_bind.sv : codeword buffer checker binding
// =============================================================================

bind lsh_cwbuf lsh_cwbuf_checker #(.NUM_ENGINES(NUM_ENGINES)) u_checker (.*);
