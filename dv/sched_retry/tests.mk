# =============================================================================
# tests.mk : scheduler and retry sequencer tests
# =============================================================================

TESTS += sched_retry
sched_retry_FILES := dv/sched_retry/sched_retry.f
sched_retry_TOP   := tb_sched_retry
sched_retry_ARGS  := +seed=1 +jobs=400

TESTS += sched_retry_stress
sched_retry_stress_FILES := dv/sched_retry/sched_retry.f
sched_retry_stress_TOP   := tb_sched_retry
sched_retry_stress_ARGS  := +seed=5 +jobs=400 +stress=1

TESTS += sched_retry_faults
sched_retry_faults_FILES := dv/sched_retry/sched_retry.f
sched_retry_faults_TOP   := tb_sched_retry
sched_retry_faults_ARGS  := +seed=3 +jobs=600 +faults=1

TESTS += sched_retry_fair
sched_retry_fair_FILES := dv/sched_retry/sched_retry.f
sched_retry_fair_TOP   := tb_sched_retry
sched_retry_fair_ARGS  := +seed=1 +jobs=1200 +fair=1

# neighbor stages with and without an aggressor, and their repeats
TESTS += sched_retry_neighbor
sched_retry_neighbor_FILES := dv/sched_retry/sched_retry.f
sched_retry_neighbor_TOP   := tb_sched_retry
sched_retry_neighbor_ARGS  := +seed=13 +jobs=600 +neighbor=1

TESTS += sched_retry_neighbor_faults
sched_retry_neighbor_faults_FILES := dv/sched_retry/sched_retry.f
sched_retry_neighbor_faults_TOP   := tb_sched_retry
sched_retry_neighbor_faults_ARGS  := +seed=17 +jobs=600 +neighbor=1 +faults=1

TESTS += retry_hcache
retry_hcache_FILES := dv/sched_retry/retry_hcache.f
retry_hcache_TOP   := tb_retry_hcache
retry_hcache_ARGS  := +seed=7 +jobs=600

# neighbor stages: folded histograms, neighbor reads beside the tracked offset
TESTS += retry_hcache_neighbor
retry_hcache_neighbor_FILES := dv/sched_retry/retry_hcache.f
retry_hcache_neighbor_TOP   := tb_retry_hcache
retry_hcache_neighbor_ARGS  := +seed=19 +jobs=600 +neighbor=1

# every slot phase upset with both engines decoding, loaded jobs and revokes
TESTS += sched_retry_phases
sched_retry_phases_FILES := dv/sched_retry/sched_retry.f
sched_retry_phases_TOP   := tb_sched_retry
sched_retry_phases_ARGS  := +seed=11 +jobs=600 +phases=1

# first pass of opcode-2 jobs: every outcome, repeats, stops, cache and upsets
TESTS += retry_first_pass
retry_first_pass_FILES := dv/sched_retry/retry_first_pass.f
retry_first_pass_TOP   := tb_retry_first_pass
retry_first_pass_ARGS  := +seed=3 +jobs=400

# upsets of the first-pass flag and of each of its copies
TESTS += retry_first_pass_flag
retry_first_pass_flag_FILES := dv/sched_retry/retry_first_pass.f
retry_first_pass_flag_TOP   := tb_retry_first_pass
retry_first_pass_flag_ARGS  := +seed=3 +jobs=120 +flag_upsets

TESTS += retry_first_pass_mixed
retry_first_pass_mixed_FILES := dv/sched_retry/retry_first_pass.f
retry_first_pass_mixed_TOP   := tb_retry_first_pass
retry_first_pass_mixed_ARGS  := +seed=8 +jobs=1500 +upsets=1

# first passes at neighbor stages, which read no neighbor
TESTS += retry_first_pass_neighbor
retry_first_pass_neighbor_FILES := dv/sched_retry/retry_first_pass.f
retry_first_pass_neighbor_TOP   := tb_retry_first_pass
retry_first_pass_neighbor_ARGS  := +seed=23 +jobs=400 +neighbor=1

# sense epochs of the stages of each slot, more than 128 stages in a slot
TESTS += sched_retry_epochs
sched_retry_epochs_FILES := dv/sched_retry/sched_retry.f
sched_retry_epochs_TOP   := tb_sched_retry
sched_retry_epochs_ARGS  := +seed=21 +jobs=600 +epochs=1

# a slot's stage that begins the other half of its epoch range waits for
# the lost-read horizon
TESTS += retry_pacing
retry_pacing_FILES := dv/sched_retry/retry_pacing.f
retry_pacing_TOP   := tb_retry_pacing
retry_pacing_ARGS  := +seed=1
