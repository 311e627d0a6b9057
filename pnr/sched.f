-f rtl/common/common.f
-f rtl/sched/sched.f
