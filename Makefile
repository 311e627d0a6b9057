# =============================================================================
# Makefile : lint, elaboration, tests and model checking
# =============================================================================

BUILD   ?= build
SEED    ?= 1
PYTHON  ?= python3
SIMS    ?= main verilator
MUTANT_JOBS ?= 4
RESULTS := $(BUILD)/results
TOP_F   := rtl/top/lsh_top.f

TESTS :=
include tools/flow.mk
include $(sort $(wildcard dv/*/tests.mk))

.PHONY: all lint test elab sim mutants model synth pnr gate accuracy formal clean FORCE
.SECONDEXPANSION:

all: lint elab test

# =============================================================================
# Lint
# =============================================================================

VERILATOR_LINT := verilator --lint-only -Wall --timing rtl/lint/waivers.vlt
SLANG_LINT     := slang --timescale 1ns/1ps

lint:
	$(VERILATOR_LINT) -f $(TOP_F) -f rtl/macros/macros_sim.f --top-module lsh_top
	$(SLANG_LINT) -f $(TOP_F) -f rtl/macros/macros_sim.f --top lsh_top

# =============================================================================
# Tests
# =============================================================================

# Every Verilator build counts line, branch and cover-point hits, and every
# run writes its own data file beside its result for make coverage
VERILATOR_COVERAGE ?= --coverage-line --coverage-user
VERILATOR_SIM := verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                 --x-assign unique --x-initial unique -j 4 -O2 $(VERILATOR_COVERAGE)

RUN_RESULTS := $(RESULTS)/models.python \
               $(foreach t,$(TESTS),$(foreach s,$(SIMS),$(RESULTS)/$(t).$(s)))

test: $(RUN_RESULTS)
	@sh dv/summary.sh dv/known_issues.txt $(RUN_RESULTS)

sim: $(RESULTS)/$(T).$(SIM)
	@tail -n 20 $(RESULTS)/$(T).$(SIM).log

$(RESULTS)/models.python: FORCE
	@mkdir -p $(@D)
	@if $(PYTHON) dv/model/test_lsh_models.py > $@.log 2>&1; then echo pass > $@; \
	  else echo fail > $@; fi
	@echo "models python: $$(cat $@)"

# The main simulator is named in tools/flow.mk
$(RESULTS)/%.main: FORCE $$($$*_DEPS)
	@mkdir -p $(@D)
	@if $(call MAIN_SIM_RUN,$($*_FILES),$($*_TOP),$($*_ARGS),$($*_RANDOM_INIT)) > $@.log 2>&1 \
	    && grep -q '^TEST PASSED' $@.log; then echo pass > $@; else echo fail > $@; fi
	@echo "$* main: $$(cat $@)"

# Tests that share a file list and a top share one Verilator build
VBIN = $(BUILD)/vbin/$($(1)_TOP)@$(subst /,+,$($(1)_FILES))

$(BUILD)/vbin/%/sim: FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@$(VERILATOR_SIM) -f $(subst +,/,$(lastword $(subst @, ,$*))) \
	  --top-module $(firstword $(subst @, ,$*)) -Mdir $(@D) -o sim > $(@D)/build.log 2>&1 \
	  || echo "verilator build failed: $(@D)/build.log"

$(RESULTS)/%.verilator: FORCE $$($$*_DEPS) $$(call VBIN,$$*)/sim
	@mkdir -p $(@D)
	@rm -f $@.dat
	@if [ -x $(call VBIN,$*)/sim ] && $(call VBIN,$*)/sim +verilator+seed+$(SEED) \
	      +verilator+rand+reset+2 +verilator+coverage+file+$@.dat $($*_ARGS) > $@.log 2>&1 \
	    && grep -q '^TEST PASSED' $@.log; then echo pass > $@; else echo fail > $@; fi
	@echo "$* verilator: $$(cat $@)"

# =============================================================================
# Coverage of the last make test, from its Verilator runs
# =============================================================================

.PHONY: coverage

COVERAGE_RESULTS := $(foreach t,$(TESTS),$(RESULTS)/$(t).verilator)

coverage:
	$(PYTHON) dv/coverage/coverage.py --work-dir $(BUILD)/coverage --top-f $(TOP_F) \
	  --exclusions dv/coverage/exclusions.txt $(COVERAGE_RESULTS)

# Decoding accuracy of both models and the engine RTL against the floating-point bar
ACCURACY_JOBS ?= $(shell n=$$(nproc); echo $$(( n < 4 ? n : 4 )))
ACCURACY_SIM  := $(call VBIN,engine_hard)/sim

accuracy: $(ACCURACY_SIM)
	$(PYTHON) dv/model/accuracy.py --count 2000 --jobs $(ACCURACY_JOBS) --sim $(ACCURACY_SIM) \
	  --work $(BUILD)/accuracy

# =============================================================================
# Mutants: deliberate one-line faults, each applied to a copy of the RTL
# =============================================================================

# Survivors that equiv.py proves equivalent to the source in the same run
MUTANT_PROVED := 007 012 013 021 022 028 029

# The proofs run beside the simulations, and either failing fails the target
mutants:
	@mkdir -p $(BUILD)
	@$(PYTHON) dv/mutants/equiv.py --ids $(MUTANT_PROVED) --work-dir $(BUILD)/equiv \
	  --jobs $(MUTANT_JOBS) > $(BUILD)/equiv.log 2>&1 & proofs=$$!; \
	$(PYTHON) dv/mutants/run.py --sim verilator --work-dir $(BUILD)/mutants \
	  --jobs $(MUTANT_JOBS) --known dv/known_issues.txt --proved $(MUTANT_PROVED); \
	sims=$$?; wait $$proofs; proved=$$?; cat $(BUILD)/equiv.log; \
	[ $$sims -eq 0 ] && [ $$proved -eq 0 ]

# =============================================================================
# Elaboration and synthesis
# =============================================================================

elab:
	@mkdir -p $(BUILD)/elab
	$(call ELAB_RUN,$(TOP_F),lsh_top,$(BUILD)/elab)

SYNTH_TOP    ?= lsh_top
SYNTH_F      ?= $(TOP_F)
SYNTH_PARAMS ?=

# Units of the block by instance path, for the flop and macro split
SYNTH_UNITS := regs=u_regs intake=u_intake sched=u_sched retry=u_retry \
               assembler=u_assembler cwbuf=u_cwbuf engine0=g_engine[0] \
               engine1=g_engine[1] output=u_output

synth:
	@mkdir -p $(BUILD)/synth/$(SYNTH_TOP)
	$(call SYNTH_RUN,$(SYNTH_F),$(SYNTH_TOP),$(BUILD)/synth/$(SYNTH_TOP),$(SYNTH_PARAMS))
	@$(call SYNTH_REPORT,$(BUILD)/synth/$(SYNTH_TOP),$(SYNTH_TOP),$(if $(filter lsh_top,$(SYNTH_TOP)),$(SYNTH_UNITS)))

# =============================================================================
# Place and route, unit by unit (outside CI)
# =============================================================================

# Each unit runs whole at full size, but for these. lsh_sched (53,737
# cells) runs with 16 queues and lsh_retry (73,683 cells) with 8 slots,
# the size branches LSH_16_QUEUES and LSH_8_SLOTS of lsh_pkg, which bring
# each under 40,000 cells. The engine (about 370,000 cells) runs as its
# parts: lsh_dec_ctrl, lsh_dec_tables, lsh_dec_unload and lsh_dec_records
# whole, lsh_llrmap with LANES cut from 256 to 128 (3,807 ports at 256
# lanes pass the pin room of its die), lsh_dec_datapath with LANES cut to
# 16, and lsh_dec_update, which holds the Q FIFO, with LANES cut to 64. At
# 128 lanes (38,428 cells) its inputs missed hold at WC by 390 ps behind a
# clock tree of up to 490 ps, past what hold repair could add. PNR_<unit>
# gives the top module, then its parameters as NAME=VALUE and the define
# of a package size branch by its bare name.
PNR_UNITS ?= intake sched retry assembler cwbuf output regs \
             engine_ctrl engine_tables engine_llrmap engine_unload engine_datapath \
             engine_records engine_update

PNR_intake          := lsh_intake
PNR_sched           := lsh_sched LSH_16_QUEUES
PNR_retry           := lsh_retry LSH_8_SLOTS
PNR_assembler       := lsh_assembler
PNR_cwbuf           := lsh_cwbuf
PNR_output          := lsh_output
PNR_regs            := lsh_regs
PNR_engine_ctrl     := lsh_dec_ctrl
PNR_engine_tables   := lsh_dec_tables
PNR_engine_llrmap   := lsh_llrmap LANES=128
PNR_engine_unload   := lsh_dec_unload
PNR_engine_datapath := lsh_dec_datapath LANES=16
PNR_engine_records  := lsh_dec_records
PNR_engine_update   := lsh_dec_update LANES=64

PNR_DIR   = $(abspath $(BUILD)/pnr/$(1))
PNR_TOP   = $(firstword $(PNR_$(1)))
PNR_PARAM = $(wordlist 2,9,$(PNR_$(1)))

pnr: $(foreach u,$(PNR_UNITS),$(BUILD)/pnr/$(u)/done)
	$(PYTHON) pnr/check_reports.py $(foreach u,$(PNR_UNITS),$(call PNR_DIR,$(u)))

# A unit's steps run on when one fails, and check_reports.py judges them all
$(BUILD)/pnr/%/done: FORCE
	@rm -rf $(call PNR_DIR,$*) && mkdir -p $(call PNR_DIR,$*)/synth
	$(call SYNTH_RUN,$(TOP_F),$(call PNR_TOP,$*),$(call PNR_DIR,$*)/synth,$(call PNR_PARAM,$*),--stages $(call PNR_DIR,$*)/synth/stages)
	@date +%s > $(call PNR_DIR,$*)/start
	-$(call PNR_RUN,$*,$(call PNR_DIR,$*),$(call PNR_TOP,$*),$(call PNR_DIR,$*)/synth/$(call PNR_TOP,$*).v); \
	  echo $$? > $(call PNR_DIR,$*)/layout.status
	@echo $$(( $$(date +%s) - $$(cat $(call PNR_DIR,$*)/start) )) > $(call PNR_DIR,$*)/layout.seconds
	-if [ "$$(cat $(call PNR_DIR,$*)/layout.status)" = 0 ]; then \
	  $(call EQUIV_RUN,$(TOP_F),$(call PNR_TOP,$*),$(call PNR_PARAM,$*),$(call PNR_DIR,$*)/results/asap7/$*/base/6_final.v,$(call PNR_DIR,$*)/synth/stages,$(call PNR_DIR,$*)/equiv); \
	else mkdir -p $(call PNR_DIR,$*)/equiv && echo "not run, the layout failed" > $(call PNR_DIR,$*)/equiv/result; fi
	-$(PYTHON) pnr/check_reports.py $(call PNR_DIR,$*)
	@touch $@

# =============================================================================
# Gate level (outside CI)
# =============================================================================

# The synthesized block under the top-level testbench, and a reset check
# from unknown flop values, as dv/gate/tests.mk lists them
GATE_TESTS := top_smoke gate_reset

gate: $(foreach t,$(GATE_TESTS),$(RESULTS)/gate_$(t).main)
	@for t in $(GATE_TESTS); do echo "gate $$t: $$(cat $(RESULTS)/gate_$$t.main)"; done
	@! grep -L -x pass $(foreach t,$(GATE_TESTS),$(RESULTS)/gate_$(t).main) | grep -q .

# =============================================================================
# Formal proofs at reduced sizes
# =============================================================================

FORMAL_PROOFS := formal/fifo_dup.sby formal/sched_slots.sby formal/sched_wdrr.sby \
                 formal/retry_jobs.sby
FORMAL_JOBS   ?= 2

formal:
	$(PYTHON) formal/run_proofs.py --work-dir $(BUILD)/formal --jobs $(FORMAL_JOBS) $(FORMAL_PROOFS)

# =============================================================================
# Protocol model (outside CI)
# =============================================================================

MODELS := $(wildcard model/*.m)

model:
	@mkdir -p $(BUILD)/model
	@for m in $(MODELS); do \
	  name=$$(basename $$m .m); \
	  rumur --output $(BUILD)/model/$$name.c $$m && \
	  cc -std=c11 -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread && \
	  timeout 300 $(BUILD)/model/$$name || exit 1; \
	done

clean:
	rm -rf $(BUILD)

FORCE:
