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

.PHONY: all lint test elab sim mutants model synth accuracy clean FORCE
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

VERILATOR_SIM := verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                 --x-assign unique --x-initial unique -j 4 -O2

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
	@if [ -x $(call VBIN,$*)/sim ] && $(call VBIN,$*)/sim +verilator+seed+$(SEED) \
	      +verilator+rand+reset+2 $($*_ARGS) > $@.log 2>&1 \
	    && grep -q '^TEST PASSED' $@.log; then echo pass > $@; else echo fail > $@; fi
	@echo "$* verilator: $$(cat $@)"

# Decoding accuracy of the bit-exact model against the floating-point bar
accuracy:
	$(PYTHON) dv/model/accuracy.py --count 2000

# =============================================================================
# Mutants: deliberate one-line faults, each applied to a copy of the RTL
# =============================================================================

# Survivors that equiv.py proves equivalent to the source in the same run
MUTANT_PROVED := 007 012 013 021 028 029

mutants:
	$(PYTHON) dv/mutants/equiv.py --ids $(MUTANT_PROVED) --work-dir $(BUILD)/equiv \
	  --jobs $(MUTANT_JOBS)
	$(PYTHON) dv/mutants/run.py --sim verilator --work-dir $(BUILD)/mutants \
	  --jobs $(MUTANT_JOBS) --known dv/known_issues.txt --proved $(MUTANT_PROVED)

# =============================================================================
# Elaboration and synthesis
# =============================================================================

elab:
	@mkdir -p $(BUILD)/elab
	$(call ELAB_RUN,$(TOP_F),lsh_top,$(BUILD)/elab)

SYNTH_TOP ?= lsh_top
SYNTH_F   ?= $(TOP_F)

synth:
	@mkdir -p $(BUILD)/synth/$(SYNTH_TOP)
	$(call SYNTH_RUN,$(SYNTH_F),$(SYNTH_TOP),$(BUILD)/synth/$(SYNTH_TOP))
	@grep -i -E 'slack|period|cells|area' $(BUILD)/synth/$(SYNTH_TOP)/synth.log | tail -n 12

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
