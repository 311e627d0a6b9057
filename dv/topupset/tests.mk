# =============================================================================
# tests.mk : control upsets under traffic
# =============================================================================

UPSET_VECTORS := $(BUILD)/vectors/topupset
UPSET_MODEL   := dv/model/lsh_upset_tests.py dv/model/lsh_top_tests.py dv/model/lsh_system.py \
                 dv/model/lsh_code.py dv/model/lsh_decoder.py dv/model/lsh_bf.py dv/tests/cases/code_table.hex

$(UPSET_VECTORS)/%/program.txt: $(UPSET_MODEL)
	$(PYTHON) dv/model/lsh_upset_tests.py $* $(@D)

# every slot phase and every state of the stage issue
TESTS += topupset_retry
topupset_retry_FILES := dv/topupset/tb_lsh_topupset.f
topupset_retry_TOP   := tb_lsh_top
topupset_retry_ARGS  := +vectors=$(UPSET_VECTORS)/topupset_retry +seed=41 +watchdog=1500000
topupset_retry_DEPS  := $(UPSET_VECTORS)/topupset_retry/program.txt

# decode and load FSMs and Q FIFO pointers of both engines
TESTS += topupset_engine
topupset_engine_FILES := dv/topupset/tb_lsh_topupset.f
topupset_engine_TOP   := tb_lsh_top
topupset_engine_ARGS  := +vectors=$(UPSET_VECTORS)/topupset_engine +seed=42 +watchdog=1500000
topupset_engine_DEPS  := $(UPSET_VECTORS)/topupset_engine/program.txt

# queue pointers, intake peek, scheduler admission and assembler
TESTS += topupset_front
topupset_front_FILES := dv/topupset/tb_lsh_topupset.f
topupset_front_TOP   := tb_lsh_top
topupset_front_ARGS  := +vectors=$(UPSET_VECTORS)/topupset_front +seed=43 +watchdog=1500000
topupset_front_DEPS  := $(UPSET_VECTORS)/topupset_front/program.txt

# staging buffers, record FSM and AXI writer of the output
TESTS += topupset_output
topupset_output_FILES := dv/topupset/tb_lsh_topupset.f
topupset_output_TOP   := tb_lsh_top
topupset_output_ARGS  := +vectors=$(UPSET_VECTORS)/topupset_output +seed=44 +watchdog=1500000
topupset_output_DEPS  := $(UPSET_VECTORS)/topupset_output/program.txt

# register block FSMs under traffic, beside idle upsets of three other units
TESTS += topupset_regs
topupset_regs_FILES := dv/topupset/tb_lsh_topupset.f
topupset_regs_TOP   := tb_lsh_top
topupset_regs_ARGS  := +vectors=$(UPSET_VECTORS)/topupset_regs +seed=45 +watchdog=1500000 +regs_upsets
topupset_regs_DEPS  := $(UPSET_VECTORS)/topupset_regs/program.txt

# unload FSMs of both engines, with every data result written once
TESTS += topupset_unload
topupset_unload_FILES := dv/topupset/tb_lsh_topupset.f
topupset_unload_TOP   := tb_lsh_top
topupset_unload_ARGS  := +vectors=$(UPSET_VECTORS)/topupset_unload +seed=45 +watchdog=1500000 +data_once
topupset_unload_DEPS  := $(UPSET_VECTORS)/topupset_unload/program.txt

# hold FSM of each engine lane of the codeword buffer
TESTS += topupset_cwbuf
topupset_cwbuf_FILES := dv/topupset/tb_lsh_topupset.f
topupset_cwbuf_TOP   := tb_lsh_top
topupset_cwbuf_ARGS  := +vectors=$(UPSET_VECTORS)/topupset_cwbuf +seed=45 +watchdog=1500000
topupset_cwbuf_DEPS  := $(UPSET_VECTORS)/topupset_cwbuf/program.txt

# decode, load and unload FSMs of the first-pass engine, mixed opcodes
TESTS += topupset_bf
topupset_bf_FILES := dv/topupset/tb_lsh_topupset.f
topupset_bf_TOP   := tb_lsh_top
topupset_bf_ARGS  := +vectors=$(UPSET_VECTORS)/topupset_bf +seed=46 +watchdog=1500000 +data_once
topupset_bf_DEPS  := $(UPSET_VECTORS)/topupset_bf/program.txt

# first-pass column walk, upset in the walk of each enable after a code-table write
TESTS += topupset_bf_walk
topupset_bf_walk_FILES := dv/topupset/tb_lsh_topupset.f
topupset_bf_walk_TOP   := tb_lsh_top
topupset_bf_walk_ARGS  := +vectors=$(UPSET_VECTORS)/topupset_bf_walk +seed=47 +watchdog=1500000 +data_once
topupset_bf_walk_DEPS  := $(UPSET_VECTORS)/topupset_bf_walk/program.txt
