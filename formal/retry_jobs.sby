# =============================================================================
# retry_jobs.sby : job ends, bounds and rebuilds in the retry sequencer
# =============================================================================

[tasks]
full

[options]
timeout 900
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
full: read_slang -DFORMAL -DLSH_SMALL_SIZES --top lsh_retry_formal lsh_pkg.sv lsh_retry_pkg.sv lsh_retry_slot_pkg.sv lsh_fsm_check.sv lsh_ram_1r1w.sv lsh_sched_rr.sv lsh_retry_issue.sv lsh_retry_hcache_free.sv lsh_retry_slot.sv lsh_retry_stripe.sv lsh_retry_rebuild.sv lsh_retry_picks.sv lsh_retry_messages.sv lsh_retry_events.sv lsh_retry.sv lsh_retry_formal.sv
hierarchy -top lsh_retry_formal
proc
setundef -undriven -anyseq lsh_retry_formal
flatten
select -assert-count 4 lsh_retry_formal/w:u_retry.g_slot*.u_slot.deadline_hit
abstract -value lsh_retry_formal/w:u_retry.g_slot*.u_slot.deadline_hit
select -assert-count 1 lsh_retry_formal/w:u_retry.u_issue.u_table_ram.g_flops.rdata_q
abstract -state lsh_retry_formal/w:u_retry.u_issue.u_table_ram.g_flops.rdata_q
select -assert-count 1 lsh_retry_formal/w:u_retry.u_job_ram.g_flops.rdata_q
abstract -state lsh_retry_formal/w:u_retry.u_job_ram.g_flops.rdata_q
select -assert-count 1 lsh_retry_formal/w:u_retry.u_rebuild.u_stripe.map_check_q1
abstract -state lsh_retry_formal/w:u_retry.u_rebuild.u_stripe.map_check_q1
select -assert-count 1 lsh_retry_formal/w:u_retry.u_rebuild.stripe_entry
abstract -value lsh_retry_formal/w:u_retry.u_rebuild.stripe_entry
select -assert-count 1 lsh_retry_formal/w:u_retry.slot_q
abstract -state -enable upset_slot_0 -rtlilslice 663:656 lsh_retry_formal/w:u_retry.slot_q
abstract -state -enable upset_slot_1 -rtlilslice 497:490 lsh_retry_formal/w:u_retry.slot_q
abstract -state -enable upset_slot_2 -rtlilslice 331:324 lsh_retry_formal/w:u_retry.slot_q
abstract -state -enable upset_slot_3 -rtlilslice 165:158 lsh_retry_formal/w:u_retry.slot_q
select -assert-count 1 lsh_retry_formal/w:u_retry.u_issue.issue_state_q
abstract -state -enable upset_issue lsh_retry_formal/w:u_retry.u_issue.issue_state_q
prep -top lsh_retry_formal

[files]
rtl/common/lsh_pkg.sv
rtl/retry/lsh_retry_pkg.sv
rtl/retry/lsh_retry_slot_pkg.sv
rtl/common/lsh_fsm_check.sv
rtl/common/lsh_ram_1r1w.sv
rtl/sched/lsh_sched_rr.sv
rtl/retry/lsh_retry_issue.sv
formal/lsh_retry_hcache_free.sv
rtl/retry/lsh_retry_slot.sv
rtl/retry/lsh_retry_stripe.sv
rtl/retry/lsh_retry_rebuild.sv
rtl/retry/lsh_retry_picks.sv
rtl/retry/lsh_retry_messages.sv
rtl/retry/lsh_retry_events.sv
rtl/retry/lsh_retry.sv
formal/lsh_retry_formal.sv
