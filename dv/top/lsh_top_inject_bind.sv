// =============================================================================
// lsh_top_inject_bind.sv : binds the storage-fault module into lsh_top
// =============================================================================

bind lsh_top lsh_top_inject u_inject (
    .clk           (clk),
    .engine_request(engine_cwbuf_req_valid)
);
