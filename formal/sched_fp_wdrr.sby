# =============================================================================
# sched_fp_wdrr.sby : deficit bounds of the first-pass round robin
# =============================================================================

[options]
timeout 900
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang -DFORMAL -DLSH_SMALL_SIZES --top lsh_sched_fp_wdrr_formal lsh_pkg.sv lsh_sched_rr.sv lsh_sched_fp_wdrr.sv lsh_sched_fp_wdrr_formal.sv
prep -top lsh_sched_fp_wdrr_formal

[files]
rtl/common/lsh_pkg.sv
rtl/sched/lsh_sched_rr.sv
rtl/sched/lsh_sched_fp_wdrr.sv
formal/lsh_sched_fp_wdrr_formal.sv
