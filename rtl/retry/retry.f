rtl/retry/lsh_retry_pkg.sv
rtl/retry/lsh_retry_slot_pkg.sv
rtl/retry/lsh_retry_issue.sv
rtl/retry/lsh_retry_hcache.sv
rtl/retry/lsh_retry_slot.sv
rtl/retry/lsh_retry_stripe.sv
rtl/retry/lsh_retry_rebuild.sv
rtl/retry/lsh_retry_picks.sv
rtl/retry/lsh_retry_messages.sv
rtl/retry/lsh_retry_events.sv
rtl/retry/lsh_retry.sv
