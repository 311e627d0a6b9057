-f rtl/top/lsh_top.f
-f rtl/macros/macros_sim.f
-f dv/common/common_checkers.f
rtl/regs/lsh_regs_checker.sv
dv/regs/lsh_regs_bind.sv
rtl/intake/lsh_intake_checker.sv
dv/intake/lsh_intake_bind.sv
rtl/sched/lsh_sched_checker.sv
rtl/sched/lsh_sched_wdrr_checker.sv
rtl/sched/lsh_sched_fp_checker.sv
rtl/sched/lsh_sched_fp_wdrr_checker.sv
rtl/retry/lsh_retry_checker.sv
rtl/retry/lsh_retry_rebuild_checker.sv
dv/sched_retry/lsh_sched_retry_bind.sv
rtl/retry/lsh_retry_stripe_checker.sv
dv/retry_stripe/lsh_retry_stripe_bind.sv
dv/sched/lsh_sched_arbiters_bind.sv
rtl/assembler/lsh_assembler_checker.sv
dv/assembler/lsh_assembler_bind.sv
rtl/cwbuf/lsh_cwbuf_checker.sv
dv/cwbuf/lsh_cwbuf_bind.sv
rtl/engine/lsh_engine_checker.sv
rtl/engine/lsh_dec_interlock_checker.sv
rtl/engine/lsh_dec_update_checker.sv
rtl/engine/lsh_dec_stop_checker.sv
dv/engine/lsh_engine_bind.sv
rtl/bf/lsh_bf_checker.sv
dv/bf/lsh_bf_bind.sv
dv/engine/lsh_dec_stop_bind.sv
rtl/output/lsh_output_checker.sv
rtl/output/lsh_axi_writer_checker.sv
rtl/output/lsh_output_fifo_checker.sv
dv/output/lsh_output_bind.sv
-f dv/coverage/top_cover.f
dv/top/lsh_tb_pkg.sv
dv/top/lsh_desc_bfm.sv
dv/top/lsh_nand_bfm.sv
dv/top/lsh_dram_bfm.sv
dv/top/tb_lsh_top.sv
