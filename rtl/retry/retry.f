rtl/retry/lsh_retry_pkg.sv
rtl/retry/lsh_retry_issue.sv
rtl/retry/lsh_retry_hcache.sv
rtl/retry/lsh_retry_slot.sv
rtl/retry/lsh_retry_stripe.sv
rtl/retry/lsh_retry.sv
