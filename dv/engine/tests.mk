# =============================================================================
# tests.mk : decoder engine tests against the bit-exact model
# =============================================================================

ENGINE_VECTORS := $(BUILD)/vectors/engine
ENGINE_MODEL   := dv/model/gen_engine_vectors.py dv/model/lsh_code.py \
                  dv/model/lsh_decoder.py dv/tests/cases/code_table.hex

$(ENGINE_VECTORS)/%/meta.hex: $(ENGINE_MODEL)
	@mkdir -p $(@D)
	$(PYTHON) dv/model/gen_engine_vectors.py --test $* --out $(@D)

STALL_VECTORS := $(BUILD)/vectors/stall
STALL_MODEL   := dv/model/gen_stall_vectors.py dv/model/lsh_decoder.py

$(STALL_VECTORS)/%/cases.txt: $(STALL_MODEL)
	@mkdir -p $(@D)
	$(PYTHON) dv/model/gen_stall_vectors.py --test $* --out $(@D)

# random codewords, hard and soft
TESTS += engine_hard
engine_hard_FILES := dv/engine/tb_lsh_engine.f
engine_hard_TOP   := tb_lsh_engine
engine_hard_ARGS  := +vectors=$(ENGINE_VECTORS)/engine_hard +seed=1
engine_hard_DEPS  := $(ENGINE_VECTORS)/engine_hard/meta.hex

TESTS += engine_soft
engine_soft_FILES := dv/engine/tb_lsh_engine.f
engine_soft_TOP   := tb_lsh_engine
engine_soft_ARGS  := +vectors=$(ENGINE_VECTORS)/engine_soft +seed=2 +cwbuf_ready=50 \
                     +cwbuf_latency=12
engine_soft_DEPS  := $(ENGINE_VECTORS)/engine_soft/meta.hex

# corner cases
TESTS += engine_lastiter
engine_lastiter_FILES := dv/engine/tb_lsh_engine.f
engine_lastiter_TOP   := tb_lsh_engine
engine_lastiter_ARGS  := +vectors=$(ENGINE_VECTORS)/engine_lastiter +seed=3
engine_lastiter_DEPS  := $(ENGINE_VECTORS)/engine_lastiter/meta.hex

TESTS += engine_erasure
engine_erasure_FILES := dv/engine/tb_lsh_engine.f
engine_erasure_TOP   := tb_lsh_engine
engine_erasure_ARGS  := +vectors=$(ENGINE_VECTORS)/engine_erasure +seed=4
engine_erasure_DEPS  := $(ENGINE_VECTORS)/engine_erasure/meta.hex

TESTS += engine_interlock
engine_interlock_FILES := dv/engine/tb_lsh_engine.f
engine_interlock_TOP   := tb_lsh_engine
engine_interlock_ARGS  := +vectors=$(ENGINE_VECTORS)/engine_interlock +seed=5
engine_interlock_DEPS  := $(ENGINE_VECTORS)/engine_interlock/meta.hex

TESTS += engine_midstop
engine_midstop_FILES := dv/engine/tb_lsh_engine.f
engine_midstop_TOP   := tb_lsh_engine
engine_midstop_ARGS  := +vectors=$(ENGINE_VECTORS)/engine_midstop +seed=6 +result_ready=100 \
                        +unload_ready=100 +cwbuf_ready=100
engine_midstop_DEPS  := $(ENGINE_VECTORS)/engine_midstop/meta.hex

TESTS += engine_profiles
engine_profiles_FILES := dv/engine/tb_lsh_engine.f
engine_profiles_TOP   := tb_lsh_engine
engine_profiles_ARGS  := +vectors=$(ENGINE_VECTORS)/engine_profiles +seed=7
engine_profiles_DEPS  := $(ENGINE_VECTORS)/engine_profiles/meta.hex

# stop, revoke, backpressure, reset and parity errors
TESTS += engine_abort
engine_abort_FILES := dv/engine/tb_lsh_engine.f
engine_abort_TOP   := tb_lsh_engine
engine_abort_ARGS  := +vectors=$(ENGINE_VECTORS)/engine_abort +seed=8
engine_abort_DEPS  := $(ENGINE_VECTORS)/engine_abort/meta.hex

TESTS += engine_b2b
engine_b2b_FILES := dv/engine/tb_lsh_engine.f
engine_b2b_TOP   := tb_lsh_engine
engine_b2b_ARGS  := +vectors=$(ENGINE_VECTORS)/engine_b2b +seed=9 +unload_ready=15 \
                    +result_ready=30
engine_b2b_DEPS  := $(ENGINE_VECTORS)/engine_b2b/meta.hex

TESTS += engine_reset
engine_reset_FILES := dv/engine/tb_lsh_engine.f
engine_reset_TOP   := tb_lsh_engine
engine_reset_ARGS  := +vectors=$(ENGINE_VECTORS)/engine_reset +seed=10
engine_reset_DEPS  := $(ENGINE_VECTORS)/engine_reset/meta.hex

TESTS += engine_parity
engine_parity_FILES := dv/engine/tb_lsh_engine.f
engine_parity_TOP   := tb_lsh_engine
engine_parity_ARGS  := +vectors=$(ENGINE_VECTORS)/engine_parity +seed=11 +allow_events
engine_parity_DEPS  := $(ENGINE_VECTORS)/engine_parity/meta.hex

# layers of one to three pairs
TESTS += engine_short_layers
engine_short_layers_FILES := dv/engine/tb_lsh_engine.f
engine_short_layers_TOP   := tb_lsh_engine
engine_short_layers_ARGS  := +vectors=$(ENGINE_VECTORS)/engine_short_layers +seed=14
engine_short_layers_DEPS  := $(ENGINE_VECTORS)/engine_short_layers/meta.hex

# cycle budget of an eight-iteration codeword
TESTS += engine_throughput
engine_throughput_FILES := dv/engine/tb_lsh_engine.f
engine_throughput_TOP   := tb_lsh_engine
engine_throughput_ARGS  := +vectors=$(ENGINE_VECTORS)/engine_throughput +seed=12 \
                           +cwbuf_ready=100 +cwbuf_latency=2 +result_ready=100 \
                           +unload_ready=100 +check_budget +budget=3482
engine_throughput_DEPS  := $(ENGINE_VECTORS)/engine_throughput/meta.hex

# control-logic upsets in both FSMs
TESTS += engine_fault
engine_fault_FILES := dv/engine/tb_lsh_engine.f
engine_fault_TOP   := tb_lsh_engine
engine_fault_ARGS  := +vectors=$(ENGINE_VECTORS)/engine_fault +seed=13 +allow_events
engine_fault_DEPS  := $(ENGINE_VECTORS)/engine_fault/meta.hex

# upsets of both FSMs in each busy state and behind a running decode
TESTS += engine_fault_states
engine_fault_states_FILES := dv/engine/tb_lsh_engine.f
engine_fault_states_TOP   := tb_lsh_engine
engine_fault_states_ARGS  := +vectors=$(ENGINE_VECTORS)/engine_fault_states +seed=15 +allow_events
engine_fault_states_DEPS  := $(ENGINE_VECTORS)/engine_fault_states/meta.hex

# revokes after the loaded decode has started
TESTS += engine_revoke_miss
engine_revoke_miss_FILES := dv/engine/tb_lsh_engine.f
engine_revoke_miss_TOP   := tb_lsh_engine
engine_revoke_miss_ARGS  := +vectors=$(ENGINE_VECTORS)/engine_revoke_miss +seed=16
engine_revoke_miss_DEPS  := $(ENGINE_VECTORS)/engine_revoke_miss/meta.hex

# stall detection under several profiles
TESTS += engine_stall
engine_stall_FILES := dv/engine/tb_lsh_engine.f
engine_stall_TOP   := tb_lsh_engine
engine_stall_ARGS  := +vectors=$(ENGINE_VECTORS)/engine_stall +seed=17
engine_stall_DEPS  := $(ENGINE_VECTORS)/engine_stall/meta.hex

TESTS += engine_stall_caps
engine_stall_caps_FILES := dv/engine/tb_lsh_engine.f
engine_stall_caps_TOP   := tb_lsh_engine
engine_stall_caps_ARGS  := +vectors=$(ENGINE_VECTORS)/engine_stall_caps +seed=18
engine_stall_caps_DEPS  := $(ENGINE_VECTORS)/engine_stall_caps/meta.hex

# a stop and a decode FSM upset while a stall waits for its run to break
TESTS += engine_stall_abort
engine_stall_abort_FILES := dv/engine/tb_lsh_engine.f
engine_stall_abort_TOP   := tb_lsh_engine
engine_stall_abort_ARGS  := +vectors=$(ENGINE_VECTORS)/engine_stall_abort +seed=19
engine_stall_abort_DEPS  := $(ENGINE_VECTORS)/engine_stall_abort/meta.hex

TESTS += engine_stall_fault
engine_stall_fault_FILES := dv/engine/tb_lsh_engine.f
engine_stall_fault_TOP   := tb_lsh_engine
engine_stall_fault_ARGS  := +vectors=$(ENGINE_VECTORS)/engine_stall_fault +seed=20 +allow_events
engine_stall_fault_DEPS  := $(ENGINE_VECTORS)/engine_stall_fault/meta.hex

# stop decision alone, against the model's layer-status cases
TESTS += stall_rows
stall_rows_FILES := dv/engine/tb_lsh_dec_stop.f
stall_rows_TOP   := tb_lsh_dec_stop
stall_rows_ARGS  := +vectors=$(STALL_VECTORS)/stall_rows +seed=21
stall_rows_DEPS  := $(STALL_VECTORS)/stall_rows/cases.txt

TESTS += stall_windows
stall_windows_FILES := dv/engine/tb_lsh_dec_stop.f
stall_windows_TOP   := tb_lsh_dec_stop
stall_windows_ARGS  := +vectors=$(STALL_VECTORS)/stall_windows +seed=22
stall_windows_DEPS  := $(STALL_VECTORS)/stall_windows/cases.txt

TESTS += stall_margins
stall_margins_FILES := dv/engine/tb_lsh_dec_stop.f
stall_margins_TOP   := tb_lsh_dec_stop
stall_margins_ARGS  := +vectors=$(STALL_VECTORS)/stall_margins +seed=23
stall_margins_DEPS  := $(STALL_VECTORS)/stall_margins/cases.txt

TESTS += stall_deferred
stall_deferred_FILES := dv/engine/tb_lsh_dec_stop.f
stall_deferred_TOP   := tb_lsh_dec_stop
stall_deferred_ARGS  := +vectors=$(STALL_VECTORS)/stall_deferred +seed=24
stall_deferred_DEPS  := $(STALL_VECTORS)/stall_deferred/cases.txt

TESTS += stall_caps
stall_caps_FILES := dv/engine/tb_lsh_dec_stop.f
stall_caps_TOP   := tb_lsh_dec_stop
stall_caps_ARGS  := +vectors=$(STALL_VECTORS)/stall_caps +seed=25
stall_caps_DEPS  := $(STALL_VECTORS)/stall_caps/cases.txt

TESTS += stall_zero
stall_zero_FILES := dv/engine/tb_lsh_dec_stop.f
stall_zero_TOP   := tb_lsh_dec_stop
stall_zero_ARGS  := +vectors=$(STALL_VECTORS)/stall_zero +seed=26
stall_zero_DEPS  := $(STALL_VECTORS)/stall_zero/cases.txt

TESTS += stall_random
stall_random_FILES := dv/engine/tb_lsh_dec_stop.f
stall_random_TOP   := tb_lsh_dec_stop
stall_random_ARGS  := +vectors=$(STALL_VECTORS)/stall_random +seed=27
stall_random_DEPS  := $(STALL_VECTORS)/stall_random/cases.txt
