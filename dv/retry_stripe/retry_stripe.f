-f rtl/common/common.f
rtl/retry/lsh_retry_stripe.sv
rtl/retry/lsh_retry_stripe_checker.sv
dv/retry_stripe/lsh_retry_stripe_bind.sv
dv/retry_stripe/tb_retry_stripe.sv
