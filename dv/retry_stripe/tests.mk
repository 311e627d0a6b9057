# =============================================================================
# tests.mk : stripe map check and accumulator grant tests
# =============================================================================

TESTS += retry_stripe
retry_stripe_FILES := dv/retry_stripe/retry_stripe.f
retry_stripe_TOP   := tb_retry_stripe
retry_stripe_ARGS  := +seed=1

TESTS += retry_stripe_seed9
retry_stripe_seed9_FILES := dv/retry_stripe/retry_stripe.f
retry_stripe_seed9_TOP   := tb_retry_stripe
retry_stripe_seed9_ARGS  := +seed=9
