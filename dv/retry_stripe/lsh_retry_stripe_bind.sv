// =============================================================================
// lsh_retry_stripe_bind.sv : binds the stripe map and grant checker
// =============================================================================

bind lsh_retry_stripe lsh_retry_stripe_checker #(
    .CHECK_LATENCY(CHECK_LATENCY),
    .GRANT_LATENCY(GRANT_LATENCY)
) u_lsh_retry_stripe_checker (.*);
