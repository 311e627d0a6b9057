# =============================================================================
# sched_slots.sby : slot allocation and admission in the scheduler
# =============================================================================

[options]
timeout 900
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DLSH_SMALL_SIZES --top lsh_sched_formal lsh_pkg.sv lsh_fsm_check.sv lsh_ram_1r1w.sv lsh_sched_rr.sv lsh_sched_wdrr.sv lsh_sched_revoke.sv lsh_sched_fp_wdrr.sv lsh_sched_fp.sv lsh_sched_lists.sv lsh_sched_engines.sv lsh_sched.sv lsh_sched_formal.sv
prep -top lsh_sched_formal

[files]
rtl/common/lsh_pkg.sv
rtl/common/lsh_fsm_check.sv
rtl/common/lsh_ram_1r1w.sv
rtl/sched/lsh_sched_rr.sv
rtl/sched/lsh_sched_wdrr.sv
rtl/sched/lsh_sched_revoke.sv
rtl/sched/lsh_sched_fp_wdrr.sv
rtl/sched/lsh_sched_fp.sv
rtl/sched/lsh_sched_lists.sv
rtl/sched/lsh_sched_engines.sv
rtl/sched/lsh_sched.sv
formal/lsh_sched_formal.sv
