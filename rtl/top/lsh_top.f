-f rtl/common/common.f
-f rtl/regs/regs.f
-f rtl/intake/intake.f
-f rtl/sched/sched.f
-f rtl/retry/retry.f
-f rtl/assembler/assembler.f
-f rtl/cwbuf/cwbuf.f
-f rtl/engine/engine.f
-f rtl/output/output.f
rtl/bf/lsh_bf_pkg.sv
rtl/bf/lsh_bf_rotate.sv
rtl/bf/lsh_bf_walk.sv
rtl/bf/lsh_bf_profile.sv
rtl/bf/lsh_bf_datapath.sv
rtl/bf/lsh_bf_decode.sv
rtl/bf/lsh_bf_load.sv
rtl/bf/lsh_bf_unload.sv
rtl/bf/lsh_bf_banks.sv
rtl/bf/lsh_bf.sv
rtl/top/lsh_top.sv
