# =============================================================================
# tests.mk : first-pass engine tests against the bit-exact model
# =============================================================================

BF_VECTORS := $(BUILD)/vectors/bf
BF_MODEL   := dv/model/gen_bf_vectors.py dv/model/lsh_bf.py dv/model/lsh_code.py \
              dv/tests/cases/code_table.hex

$(BF_VECTORS)/%/program.txt: $(BF_MODEL)
	@mkdir -p $(@D)
	$(PYTHON) dv/model/gen_bf_vectors.py --test $* --out $(@D)

# Buffer reads answer within 1 to 6 cycles and every ready is high 70% of
# the time. A test's own value goes ahead of these, because the testbench
# takes the first of two.
BF_PORTS := +rsp_latency=6 +req_ready=70 +result_ready=70 +unload_ready=70

# codewords clean at load
TESTS += bf_clean
bf_clean_FILES := dv/bf/tb_lsh_bf.f
bf_clean_TOP   := tb_lsh_bf
bf_clean_ARGS  := +vectors=$(BF_VECTORS)/bf_clean +seed=1 $(BF_PORTS)
bf_clean_DEPS  := $(BF_VECTORS)/bf_clean/program.txt

# codewords decoded in one iteration
TESTS += bf_one_iter
bf_one_iter_FILES := dv/bf/tb_lsh_bf.f
bf_one_iter_TOP   := tb_lsh_bf
bf_one_iter_ARGS  := +vectors=$(BF_VECTORS)/bf_one_iter +seed=2 $(BF_PORTS)
bf_one_iter_DEPS  := $(BF_VECTORS)/bf_one_iter/program.txt

# codewords decoded in several iterations
TESTS += bf_several
bf_several_FILES := dv/bf/tb_lsh_bf.f
bf_several_TOP   := tb_lsh_bf
bf_several_ARGS  := +vectors=$(BF_VECTORS)/bf_several +seed=3 $(BF_PORTS)
bf_several_DEPS  := $(BF_VECTORS)/bf_several/program.txt

# codewords that reach the cap
TESTS += bf_cap
bf_cap_FILES := dv/bf/tb_lsh_bf.f
bf_cap_TOP   := tb_lsh_bf
bf_cap_ARGS  := +vectors=$(BF_VECTORS)/bf_cap +seed=4 $(BF_PORTS)
bf_cap_DEPS  := $(BF_VECTORS)/bf_cap/program.txt

# every threshold from -5 to 0
TESTS += bf_thresholds
bf_thresholds_FILES := dv/bf/tb_lsh_bf.f
bf_thresholds_TOP   := tb_lsh_bf
bf_thresholds_ARGS  := +vectors=$(BF_VECTORS)/bf_thresholds +seed=5 $(BF_PORTS)
bf_thresholds_DEPS  := $(BF_VECTORS)/bf_thresholds/program.txt

# stops with flippable columns in flight
TESTS += bf_stop_inflight
bf_stop_inflight_FILES := dv/bf/tb_lsh_bf.f
bf_stop_inflight_TOP   := tb_lsh_bf
bf_stop_inflight_ARGS  := +vectors=$(BF_VECTORS)/bf_stop_inflight +seed=6 $(BF_PORTS)
bf_stop_inflight_DEPS  := $(BF_VECTORS)/bf_stop_inflight/program.txt

# caps 1 and 32
TESTS += bf_caps
bf_caps_FILES := dv/bf/tb_lsh_bf.f
bf_caps_TOP   := tb_lsh_bf
bf_caps_ARGS  := +vectors=$(BF_VECTORS)/bf_caps +seed=7 $(BF_PORTS)
bf_caps_DEPS  := $(BF_VECTORS)/bf_caps/program.txt

# code tables the first pass cannot use
TESTS += bf_unusable
bf_unusable_FILES := dv/bf/tb_lsh_bf.f
bf_unusable_TOP   := tb_lsh_bf
bf_unusable_ARGS  := +vectors=$(BF_VECTORS)/bf_unusable +seed=8 $(BF_PORTS)
bf_unusable_DEPS  := $(BF_VECTORS)/bf_unusable/program.txt

# 40 jobs back to back with slow buffer reads
TESTS += bf_back_to_back
bf_back_to_back_FILES := dv/bf/tb_lsh_bf.f
bf_back_to_back_TOP   := tb_lsh_bf
bf_back_to_back_ARGS  := +vectors=$(BF_VECTORS)/bf_back_to_back +seed=9 +gap=40 +rsp_latency=16 +req_ready=50 $(BF_PORTS)
bf_back_to_back_DEPS  := $(BF_VECTORS)/bf_back_to_back/program.txt

# stops while loading, loaded and decoding
TESTS += bf_abort
bf_abort_FILES := dv/bf/tb_lsh_bf.f
bf_abort_TOP   := tb_lsh_bf
bf_abort_ARGS  := +vectors=$(BF_VECTORS)/bf_abort +seed=10 $(BF_PORTS)
bf_abort_DEPS  := $(BF_VECTORS)/bf_abort/program.txt

# parity errors on the load
TESTS += bf_parity
bf_parity_FILES := dv/bf/tb_lsh_bf.f
bf_parity_TOP   := tb_lsh_bf
bf_parity_ARGS  := +vectors=$(BF_VECTORS)/bf_parity +seed=11 $(BF_PORTS)
bf_parity_DEPS  := $(BF_VECTORS)/bf_parity/program.txt

# an illegal decode state in mid-traffic
TESTS += bf_upset_decode
bf_upset_decode_FILES := dv/bf/tb_lsh_bf.f
bf_upset_decode_TOP   := tb_lsh_bf
bf_upset_decode_ARGS  := +vectors=$(BF_VECTORS)/bf_back_to_back +seed=12 +upset=decode $(BF_PORTS)
bf_upset_decode_DEPS  := $(BF_VECTORS)/bf_back_to_back/program.txt

# an illegal load state in mid-traffic
TESTS += bf_upset_load
bf_upset_load_FILES := dv/bf/tb_lsh_bf.f
bf_upset_load_TOP   := tb_lsh_bf
bf_upset_load_ARGS  := +vectors=$(BF_VECTORS)/bf_back_to_back +seed=13 +upset=load $(BF_PORTS)
bf_upset_load_DEPS  := $(BF_VECTORS)/bf_back_to_back/program.txt

# an illegal unload state in mid-traffic
TESTS += bf_upset_unload
bf_upset_unload_FILES := dv/bf/tb_lsh_bf.f
bf_upset_unload_TOP   := tb_lsh_bf
bf_upset_unload_ARGS  := +vectors=$(BF_VECTORS)/bf_back_to_back +seed=14 +upset=unload $(BF_PORTS)
bf_upset_unload_DEPS  := $(BF_VECTORS)/bf_back_to_back/program.txt

# an illegal walk state in the first walk
TESTS += bf_upset_walk
bf_upset_walk_FILES := dv/bf/tb_lsh_bf.f
bf_upset_walk_TOP   := tb_lsh_bf
bf_upset_walk_ARGS  := +vectors=$(BF_VECTORS)/bf_back_to_back +seed=15 +upset=walk $(BF_PORTS)
bf_upset_walk_DEPS  := $(BF_VECTORS)/bf_back_to_back/program.txt
