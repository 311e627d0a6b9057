# =============================================================================
# tests.mk : scheduler revoke, latency and fairness tests
# =============================================================================

TESTS += sched_s1
sched_s1_FILES := dv/sched/sched.f
sched_s1_TOP   := tb_lsh_sched
sched_s1_ARGS  := +mode=s1 +engines=1 +jobs=400 +seed=1

TESTS += sched_s1_dual
sched_s1_dual_FILES := dv/sched/sched.f
sched_s1_dual_TOP   := tb_lsh_sched
sched_s1_dual_ARGS  := +mode=s1 +engines=2 +jobs=600 +seed=2

TESTS += sched_fair
sched_fair_FILES := dv/sched/sched.f
sched_fair_TOP   := tb_lsh_sched
sched_fair_ARGS  := +mode=fair +engines=2 +jobs=1400 +seed=3

TESTS += sched_revoke_race
sched_revoke_race_FILES := dv/sched/sched.f
sched_revoke_race_TOP   := tb_lsh_sched
sched_revoke_race_ARGS  := +mode=race +engines=2 +jobs=800 +seed=4

# an idle bank is filled within a few picks while a job waits
TESTS += sched_idle_bank
sched_idle_bank_FILES := dv/sched/sched.f
sched_idle_bank_TOP   := tb_lsh_sched
sched_idle_bank_ARGS  := +mode=idle +engines=2 +jobs=900 +seed=5

# first-pass dispatch and charges against the deficit model, with re-queues
TESTS += sched_fp_order
sched_fp_order_FILES := dv/sched/sched.f
sched_fp_order_TOP   := tb_lsh_sched
sched_fp_order_ARGS  := +mode=fp_order +engines=2 +jobs=900 +seed=6

# first-pass shares of a capped and a light queue of equal weight
TESTS += sched_fp_fair
sched_fp_fair_FILES := dv/sched/sched.f
sched_fp_fair_TOP   := tb_lsh_sched
sched_fp_fair_ARGS  := +mode=fp_fair +engines=2 +jobs=1400 +seed=7

# a light first-pass job behind capped first passes
TESTS += sched_fp_s1
sched_fp_s1_FILES := dv/sched/sched.f
sched_fp_s1_TOP   := tb_lsh_sched
sched_fp_s1_ARGS  := +mode=fp_s1 +engines=2 +jobs=600 +seed=8

# stops and a queue abort of first-pass ready jobs
TESTS += sched_fp_abort
sched_fp_abort_FILES := dv/sched/sched.f
sched_fp_abort_TOP   := tb_lsh_sched
sched_fp_abort_ARGS  := +mode=fp_abort +engines=2 +jobs=800 +seed=9

# first-pass and min-sum dispatch side by side
TESTS += sched_fp_mix
sched_fp_mix_FILES := dv/sched/sched.f
sched_fp_mix_TOP   := tb_lsh_sched
sched_fp_mix_ARGS  := +mode=fp_mix +engines=2 +jobs=900 +seed=10

# stops that meet a job between its pop and its hand-over to an engine
TESTS += sched_stop_dispatch
sched_stop_dispatch_FILES := dv/sched/sched.f
sched_stop_dispatch_TOP   := tb_lsh_sched
sched_stop_dispatch_ARGS  := +mode=stop_dispatch +engines=2 +jobs=800 +seed=11

# light jobs that come back in debt while the heavy queue keeps a backlog
TESTS += sched_s1_debt
sched_s1_debt_FILES := dv/sched/sched.f
sched_s1_debt_TOP   := tb_lsh_sched
sched_s1_debt_ARGS  := +mode=s1 +heavy_backlog +engines=1 +jobs=400 +seed=12

TESTS += sched_s1_debt_dual
sched_s1_debt_dual_FILES := dv/sched/sched.f
sched_s1_debt_dual_TOP   := tb_lsh_sched
sched_s1_debt_dual_ARGS  := +mode=s1 +heavy_backlog +engines=2 +jobs=600 +seed=13

# stops in each cycle from the first-pass pop to the engine handshake
TESTS += sched_fp_stop_window
sched_fp_stop_window_FILES := dv/sched/sched.f
sched_fp_stop_window_TOP   := tb_lsh_sched
sched_fp_stop_window_ARGS  := +mode=fp_window +engines=2 +jobs=600 +seed=11

# younger first-pass jobs handed back first, each refund checked against its job
TESTS += sched_fp_end_order
sched_fp_end_order_FILES := dv/sched/sched.f
sched_fp_end_order_TOP   := tb_lsh_sched
sched_fp_end_order_ARGS  := +mode=fp_end_order +engines=2 +jobs=600 +seed=12

# picks after a revoke whose queue keeps credit for another decode
TESTS += sched_revoke_force
sched_revoke_force_FILES := dv/sched/sched.f
sched_revoke_force_TOP   := tb_lsh_sched
sched_revoke_force_ARGS  := +mode=force +engines=2 +jobs=900 +seed=14

# a light first-pass job behind first passes that run to the cap and end
# short of their charge
TESTS += sched_fp_wait
sched_fp_wait_FILES := dv/sched/sched.f
sched_fp_wait_TOP   := tb_lsh_sched
sched_fp_wait_ARGS  := +mode=fp_wait +engines=2 +jobs=600 +seed=21

# first-pass cycle shares of a capped and a light backlogged queue
TESTS += sched_fp_share_q64
sched_fp_share_q64_FILES := dv/sched/sched.f
sched_fp_share_q64_TOP   := tb_lsh_sched
sched_fp_share_q64_ARGS  := +mode=fp_share +quantum=64 +engines=2 +jobs=1200 +seed=22

TESTS += sched_fp_share_q1024
sched_fp_share_q1024_FILES := dv/sched/sched.f
sched_fp_share_q1024_TOP   := tb_lsh_sched
sched_fp_share_q1024_ARGS  := +mode=fp_share +quantum=1024 +engines=2 +jobs=1200 +seed=23

# weights 3:1 and 3:1:1 of queues kept backlogged with decodes of one length
TESTS += sched_weights_3_1
sched_weights_3_1_FILES := dv/sched/sched.f
sched_weights_3_1_TOP   := tb_lsh_sched
sched_weights_3_1_ARGS  := +mode=share +weights=3,1 +quantum=400 +engines=2 +jobs=1200 +seed=15

TESTS += sched_weights_3_1_1
sched_weights_3_1_1_FILES := dv/sched/sched.f
sched_weights_3_1_1_TOP   := tb_lsh_sched
sched_weights_3_1_1_ARGS  := +mode=share +weights=3,1,1 +quantum=400 +engines=2 +jobs=1500 +seed=16

# a capped queue of weight 3 beside a light queue of weight 1, shares of
# engine cycles at the reset QUANTUM and with the credit shifted down
TESTS += sched_share_q64
sched_share_q64_FILES := dv/sched/sched.f
sched_share_q64_TOP   := tb_lsh_sched
sched_share_q64_ARGS  := +mode=share +mixed +weights=3,1 +quantum=64 +engines=2 +jobs=2400 +seed=17

TESTS += sched_share_q1024
sched_share_q1024_FILES := dv/sched/sched.f
sched_share_q1024_TOP   := tb_lsh_sched
sched_share_q1024_ARGS  := +mode=share +mixed +weights=24,8 +quantum=1024 +engines=2 +jobs=2400 +seed=18

# a light queue of one-iteration jobs, one at a time and back in debt after
# each, beside a capped backlog, every profile at cap 8
TESTS += sched_light_debt_q1024
sched_light_debt_q1024_FILES := dv/sched/sched.f
sched_light_debt_q1024_TOP   := tb_lsh_sched
sched_light_debt_q1024_ARGS  := +mode=s1 +heavy_backlog +light_iters=1 +every_cap=8 +quantum=1024 +engines=1 +jobs=400 +seed=19

TESTS += sched_light_debt_q64
sched_light_debt_q64_FILES := dv/sched/sched.f
sched_light_debt_q64_TOP   := tb_lsh_sched
sched_light_debt_q64_ARGS  := +mode=s1 +heavy_backlog +light_iters=1 +every_cap=8 +quantum=64 +engines=1 +jobs=400 +seed=20

# a light queue of weight 1 fed one job at a time beside a backlog of weight
# 7, every decode capped, shares of engine and first-pass engine cycles
TESTS += sched_drain_share
sched_drain_share_FILES := dv/sched/sched.f
sched_drain_share_TOP   := tb_lsh_sched
sched_drain_share_ARGS  := +mode=drain +quantum=400 +engines=2 +jobs=1600 +seed=24

TESTS += sched_fp_drain_share
sched_fp_drain_share_FILES := dv/sched/sched.f
sched_fp_drain_share_TOP   := tb_lsh_sched
sched_fp_drain_share_ARGS  := +mode=fp_drain +quantum=400 +engines=2 +jobs=1600 +seed=25
