-f rtl/common/common.f
-f rtl/regs/regs.f
-f rtl/intake/intake.f
-f rtl/sched/sched.f
-f rtl/retry/retry.f
-f rtl/assembler/assembler.f
-f rtl/cwbuf/cwbuf.f
-f rtl/engine/engine.f
-f rtl/output/output.f
-f rtl/bf/bf.f
rtl/top/lsh_top.sv
