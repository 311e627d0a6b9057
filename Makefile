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

.PHONY: all lint lint-shipped lint-layouts test summary elab sim mutants mutant-checks model synth pnr \
        gate accuracy formal ci release clean FORCE
.SECONDEXPANSION:

all: lint elab test

# =============================================================================
# Lint
# =============================================================================

VERILATOR_LINT := verilator --lint-only -Wall --timing rtl/lint/waivers.vlt
SLANG_LINT     := slang --timescale 1ns/1ps
LINT_FILES     := -f $(TOP_F) -f rtl/macros/macros_sim.f

# make lint checks the shipped top. Every build that a layout takes, as
# PNR_<run> gives its top module, parameters and size branch, is linted by
# make lint-layouts before a release, with the waivers of
# rtl/lint/layout_waivers.vlt added, each with its reason. Each layout build
# is a job of its own, so that make -j lints them side by side.
LINT_RUNS = $(addprefix lint-layout-,$(PNR_RUNS))

lint: lint-shipped

lint-layouts: $$(LINT_RUNS)

lint-shipped:
	$(VERILATOR_LINT) $(LINT_FILES) --top-module lsh_top
	$(SLANG_LINT) $(LINT_FILES) --top lsh_top

# Parameters as NAME=VALUE, and a bare NAME as a define
LINT_VERILATOR_ARGS = $(foreach p,$(1),$(if $(findstring =,$(p)),-G$(p),+define+$(p)))
LINT_SLANG_ARGS     = $(foreach p,$(1),$(if $(findstring =,$(p)),-G $(p),-D $(p)))

lint-layout-%:
	@mkdir -p $(BUILD)/lint
	@$(VERILATOR_LINT) rtl/lint/layout_waivers.vlt $(LINT_FILES) --top-module $(call PNR_TOP,$*) \
	  $(call LINT_VERILATOR_ARGS,$(call PNR_PARAM,$*)) > $(BUILD)/lint/$*.log 2>&1 \
	  && $(SLANG_LINT) $(LINT_FILES) --top $(call PNR_TOP,$*) \
	  $(call LINT_SLANG_ARGS,$(call PNR_PARAM,$*)) >> $(BUILD)/lint/$*.log 2>&1 \
	  && echo "lint $* ($(PNR_$*)): pass" \
	  || { grep -E '^%(Warning|Error)|(warning|error):' $(BUILD)/lint/$*.log; \
	       echo "lint $* ($(PNR_$*)): fail"; exit 1; }

# =============================================================================
# Tests
# =============================================================================

# Every Verilator build of the test list counts line, branch and cover-point
# hits, and every run writes its own data file beside its result for make
# coverage. The C++ of a build is compiled at -O1 and not at Verilator's -Os,
# which took twice the compile time on the top-level testbench and gave no
# faster runs. -O2 also doubled that compile time, and its runs of
# top_read_lost were no more than 2% faster. -O0 made a unit run ten times
# slower. Under make -j, Verilator leaves its -j out and its C++ compile
# takes job slots from the make that runs it, so the two job counts below
# count only in a make without -j.
VERILATOR_COVERAGE  ?= --coverage-line --coverage-user
VERILATOR_JOBS      ?= 4
LONG_VERILATOR_JOBS ?= 8
VERILATOR_CXX_OPT   ?= -O1
# The C++ of a build is compiled by clang where it is installed, which took
# a fifth less CPU time than g++ on the sched_retry testbench and gave runs
# 15% faster, and by g++ otherwise. Verilator was configured for g++, so
# clang gets its own standard flag, and clang 14 the coroutine flag it
# needs for C++20 coroutines.
VERILATOR_CXX       ?= $(firstword $(shell command -v clang++-14 clang++ 2> /dev/null) g++)
VERILATOR_CXX_FLAGS  = $(if $(findstring clang,$(VERILATOR_CXX)),CFG_CXXFLAGS_STD_NEWEST=-std=gnu++20 \
                       CFG_CXXFLAGS_COROUTINES=$(if $(findstring clang++-14,$(VERILATOR_CXX)),-fcoroutines-ts))
VERILATOR_SIM := verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                 --x-assign unique --x-initial unique -O2 \
                 -MAKEFLAGS 'OPT_FAST=$(VERILATOR_CXX_OPT) OPT_GLOBAL=$(VERILATOR_CXX_OPT) \
                 CXX=$(VERILATOR_CXX) $(VERILATOR_CXX_FLAGS)' \
                 $(VERILATOR_COVERAGE)

# Plusargs added to every run, such as the number of a mutant
PLUSARGS ?=

# Set VERILATOR_REBUILD empty to run a Verilator build made before
VERILATOR_REBUILD ?= FORCE

# Builds made by an earlier make of the same CI run, never made again
VERILATOR_BUILT ?=

# Set VERILATOR_TIDY to keep only the binary and log of a good build. A
# top-level build leaves about 290 MB, 200 MB of it precompiled headers.
VERILATOR_TIDY ?=

# File lists that differ only by bound modules, which stay idle until the
# program of a test calls on them, share one Verilator build of their union
SHARED_LISTS       := top topcfg
SHARED_LIST_top    := dv/top/tb_lsh_top_upset.f dv/top/tb_lsh_top_inject.f \
                      dv/top/tb_lsh_top_cex.f dv/top/tb_lsh_top.f
SHARED_LIST_topcfg := dv/topsoak/tb_lsh_topsoak.f dv/topcfg/tb_lsh_topcfg.f
SHARED_LIST_FILES  := $(foreach l,$(SHARED_LISTS),$(BUILD)/lists/$(l).f)

# Verilator file list of a test
VLIST = $(or $(firstword $(foreach l,$(SHARED_LISTS),$(if $(filter $($(1)_FILES), \
        $(SHARED_LIST_$(l))),$(BUILD)/lists/$(l).f))),$($(1)_FILES))

# Tests of one Verilator file list and top share one build
VBIN = $(BUILD)/vbin/$($(1)_TOP)@$(subst /,+,$(call VLIST,$(1)))

# Builds and runs of the whole block take several times longer than those
# of a unit, so make -j starts them first
TEST_LISTS  := $(sort $(foreach t,$(TESTS),$($(t)_FILES)))
BLOCK_LISTS := $(if $(TEST_LISTS),$(shell grep -l -e 'rtl/top/lsh_top\.f' -e 'dv/top/tb_lsh_top\.f' \
                 $(wildcard $(TEST_LISTS)) /dev/null))
BLOCK_TESTS := $(foreach t,$(TESTS),$(if $(filter $($(t)_FILES),$(BLOCK_LISTS)),$(t)))
UNIT_TESTS  := $(filter-out $(BLOCK_TESTS),$(TESTS))

# Tests that run for minutes start before the other tests of their build.
# top_read_lost took 670 s of CPU in Verilator, longer than any build.
LONG_TESTS := top_read_lost

# Tests that run longest, slowest first, by single runs and their job
# counts. CI starts their runs ahead of the other tests.
SLOW_TESTS := top_fairness top_fairness_stall top_fp_fairness top_e2e_wear topupset_bf top_fp_wear \
              topupset_engine topupset_retry top_soak_mixed_s58 top_soak_mixed topupset_regs \
              topupset_front top_throughput top_fp_mixed_throughput top_fp_throughput

reverse = $(if $(1),$(call reverse,$(wordlist 2,$(words $(1)),$(1))) $(firstword $(1)))

# Builds and Verilator runs of the long tests
LONG_RUN_TESTS := $(filter $(LONG_TESTS),$(TESTS))
LONG_VBUILDS   := $(if $(filter verilator,$(SIMS)),$(sort $(foreach t,$(LONG_RUN_TESTS),$(call VBIN,$(t))/sim)))
LONG_RUNS      := $(if $(filter verilator,$(SIMS)),$(LONG_RUN_TESTS:%=$(RESULTS)/%.verilator))
LONG_DEPS      := $(foreach t,$(LONG_RUN_TESTS),$($(t)_DEPS))

BLOCK_VBUILDS := $(sort $(foreach t,$(BLOCK_TESTS),$(call VBIN,$(t))/sim))
VBUILDS       := $(BLOCK_VBUILDS) $(sort $(foreach t,$(UNIT_TESTS),$(call VBIN,$(t))/sim))
RUNS     = $(foreach s,$(SIMS),$(foreach t,$(1),$(RESULTS)/$(t).$(s)))

RUN_RESULTS := $(RESULTS)/models.python \
               $(foreach t,$(TESTS),$(foreach s,$(SIMS),$(RESULTS)/$(t).$(s)))

TEST_SUMMARY = sh dv/summary.sh dv/known_issues.txt $(RUN_RESULTS)

test: $(if $(filter verilator,$(SIMS)),$(VBUILDS)) $(call RUNS,$(LONG_RUN_TESTS)) \
      $(call RUNS,$(BLOCK_TESTS)) $(call RUNS,$(UNIT_TESTS)) $(RUN_RESULTS)
	@$(TEST_SUMMARY)

# The results of the last test run and the stage times of the last make ci,
# without running anything
summary:
	@sh dv/summary.sh -s $(STAGES) dv/known_issues.txt $(if $(wildcard $(STAGES)/start),$(CI_RESULTS),$(RUN_RESULTS))

sim: $(RESULTS)/$(T).$(SIM)
	@tail -n 20 $(RESULTS)/$(T).$(SIM).log

$(RESULTS)/models.python: FORCE
	@mkdir -p $(@D)
	@if $(PYTHON) dv/model/test_lsh_models.py > $@.log 2>&1; then echo pass > $@; \
	  else echo fail > $@; fi
	@echo "models python: $$(cat $@)"

# In a test run, the first test of each file list and top compiles the image of
# the main simulator, and the other tests of that list wait for it, so that the
# image is compiled once. A slow test leads only a list that has no other, so
# that the wait is short. CI runs the leaders in a phase of their own.
MAIN_KEY     = $($(1)_TOP)@$($(1)_FILES)
LEADER_ORDER := $(filter-out $(SLOW_TESTS),$(TESTS)) $(call reverse,$(filter $(TESTS),$(SLOW_TESTS)))
$(foreach t,$(LEADER_ORDER),$(if $($(t)_RANDOM_INIT)$(LEADER_OF_$(call MAIN_KEY,$(t))),,$(eval \
  LEADER_OF_$(call MAIN_KEY,$(t)) := $(t))))
MAIN_LEADER  = $(LEADER_OF_$(call MAIN_KEY,$(1)))
MAIN_WAIT    = $(if $(filter test,$(MAKECMDGOALS)),$(if $($(1)_RANDOM_INIT),,$(filter-out \
               $(RESULTS)/$(1).main,$(patsubst %,$(RESULTS)/%.main,$(call MAIN_LEADER,$(1))))))
MAIN_LEADERS := $(sort $(foreach t,$(TESTS),$(if $($(t)_RANDOM_INIT),,$(call MAIN_LEADER,$(t)))))

# The main simulator is named in tools/flow.mk
$(RESULTS)/%.main: FORCE $$($$*_DEPS) | $$(call MAIN_WAIT,$$*)
	@mkdir -p $(@D)
	@if $(call MAIN_SIM_RUN,$($*_FILES),$($*_TOP),$($*_ARGS) $(PLUSARGS),$($*_RANDOM_INIT)) \
	    > $@.log 2>&1 && grep -q '^TEST PASSED' $@.log; then echo pass > $@; else echo fail > $@; fi
	@echo "$* main: $$(cat $@)"

$(BUILD)/lists/%.f: $$(SHARED_LIST_$$*)
	@mkdir -p $(@D)
	@{ echo "// union of $^, written by the Makefile"; awk '!seen[$$0]++' $^; } > $@

# Union list of a build, where it is one
VBIN_UNION = $(filter $(BUILD)/lists/%.f,$(subst +,/,$(lastword $(subst @, ,$(1)))))

$(BUILD)/vbin/%/sim: $(VERILATOR_REBUILD) $$(call VBIN_UNION,$$*)
	@mkdir -p $(@D)
	@rm -f $@
	@$(VERILATOR_SIM) -j $(if $(filter $@,$(LONG_VBUILDS)),$(LONG_VERILATOR_JOBS),$(VERILATOR_JOBS)) \
	  -f $(subst +,/,$(lastword $(subst @, ,$*))) \
	  --top-module $(firstword $(subst @, ,$*)) -Mdir $(@D) -o sim > $(@D)/build.log 2>&1 \
	  || echo "verilator build failed: $(@D)/build.log"
	@$(if $(VERILATOR_TIDY),[ ! -x $@ ] || find $(@D) -type f ! -name sim ! -name build.log -delete)

ifneq ($(strip $(VERILATOR_BUILT)),)
$(VERILATOR_BUILT): ;
endif

$(RESULTS)/%.verilator: FORCE $$($$*_DEPS) $$(call VBIN,$$*)/sim
	@mkdir -p $(@D)
	@rm -f $@.dat $@.log
	@if [ -x $(call VBIN,$*)/sim ] && $(call VBIN,$*)/sim +verilator+seed+$(SEED) \
	      +verilator+rand+reset+2 +verilator+coverage+file+$@.dat $($*_ARGS) $(PLUSARGS) \
	      > $@.log 2>&1 && grep -q '^TEST PASSED' $@.log; then echo pass > $@; \
	  else echo fail > $@; fi
	@echo "$* verilator: $$(cat $@)"

# =============================================================================
# Coverage of the last make test, from its Verilator runs
# =============================================================================

.PHONY: coverage coverage-checks

COVERAGE_RESULTS := $(foreach t,$(TESTS),$(RESULTS)/$(t).verilator)
COVERAGE_RUN      = $(PYTHON) dv/coverage/coverage.py --work-dir $(BUILD)/coverage \
                    --top-f $(TOP_F) --exclusions dv/coverage/exclusions.txt --known dv/known_issues.txt \
                    $(COVERAGE_RESULTS)

coverage:
	$(COVERAGE_RUN)

# The same report as soon as the Verilator runs of the same make are done
coverage-checks: $(COVERAGE_RESULTS)
	@$(COVERAGE_RUN) > $(BUILD)/coverage.log 2>&1; status=$$?; cat $(BUILD)/coverage.log; \
	exit $$status

# Decoding accuracy of both models and the engine RTL against the floating-point bar
ACCURACY_JOBS ?= $(shell n=$$(nproc); echo $$(( n < 4 ? n : 4 )))
ACCURACY_SIM  := $(call VBIN,engine_hard)/sim
ACCURACY_ARGS ?=

# Stall sets: the use-case-4 codewords at cap 32, and 2,000 codewords above
# the waterfall, each with W = 0, W = 3 and M = 0, and W = 3 and M = 16
accuracy: $(ACCURACY_SIM)
	$(PYTHON) dv/model/accuracy.py --count 2000 --jobs $(ACCURACY_JOBS) --sim $(ACCURACY_SIM) \
	  --stall-cap 32 --stall-rate 0.024 --stall-count 2000 \
	  --work $(BUILD)/accuracy $(ACCURACY_ARGS)

# First-pass success rate of the model and the first-pass engine RTL, codeword by codeword
.PHONY: fp-accuracy
FP_ACCURACY_JOBS ?= 3
FP_ACCURACY_SIM  := $(call VBIN,bf_clean)/sim

fp-accuracy: $(FP_ACCURACY_SIM)
	$(PYTHON) dv/model/fp_accuracy.py --count 2000 --jobs $(FP_ACCURACY_JOBS) --sim $(FP_ACCURACY_SIM) \
	  --work $(BUILD)/fp_accuracy

# Neighbor stage against the plain stage with the same victim reads, on
# coupled cells, in the bit-exact model and the engine RTL
.PHONY: nbr-accuracy
NBR_ACCURACY_JOBS ?= 3

nbr-accuracy: $(ACCURACY_SIM)
	$(PYTHON) dv/model/nbr_accuracy.py --count 2000 --jobs $(NBR_ACCURACY_JOBS) --sim $(ACCURACY_SIM) \
	  --work $(BUILD)/nbr_accuracy

# =============================================================================
# Mutants: deliberate one-line faults, each applied to a copy of the RTL
# =============================================================================

# Survivors that equiv.py proves equivalent to the source in the same run
MUTANT_PROVED := 007 012 013 022 028 029 032 036 039

# The mutants run in the main simulator, whose image of a copy compiles in
# seconds where a Verilator build of it took minutes. MUTANT_SIM=verilator
# runs them in Verilator. The pattern of the main simulator's build errors
# (tools/flow.mk) keeps a copy that does not compile from counting as killed.
MUTANT_SIM  ?= main
MUTANT_ARGS  = --sim $(MUTANT_SIM) $(if $(filter main,$(MUTANT_SIM)),--build-error-re '$(MAIN_SIM_BUILD_ERROR_RE)')

# Each test of the table runs its mutants on one build, and each proof is a
# job of its own, so that make -j shares the cores among them
MUTANT_TESTS  := $(sort $(shell awk -F, '/^[0-9]/ {print $$NF}' dv/mutants/mutants.csv))
MUTANT_RUNS   := $(foreach t,$(MUTANT_TESTS),$(BUILD)/mutants/$(t).done)
MUTANT_PROOFS := $(foreach i,$(MUTANT_PROVED),$(BUILD)/equiv/$(i).status)
EQUIV_JOBS    ?= 1

# Mutant runs and proofs made by an earlier make of the same CI run
MUTANTS_DONE ?=
ifneq ($(strip $(MUTANTS_DONE)),)
$(MUTANTS_DONE): ;
endif

mutants:
	@$(MAKE) --no-print-directory -j $(MUTANT_JOBS) mutant-checks CI_PROOFS=yes

# Either a survivor that is not proved or a proof that fails fails the target
# Without CI_PROOFS=yes, as in CI, the proofs are not run and their rows are
# reported as proved elsewhere
CHECKED_PROOFS = $(if $(filter yes,$(CI_PROOFS)),$(MUTANT_PROOFS))

mutant-checks: $$(CHECKED_PROOFS) $(MUTANT_RUNS)
	@$(if $(CHECKED_PROOFS),cat $(CHECKED_PROOFS:.status=.log))
	@$(PYTHON) dv/mutants/run.py --sim $(MUTANT_SIM) --work-dir $(BUILD)/mutants --report-only \
	  --known dv/known_issues.txt $(if $(CHECKED_PROOFS),--proved,--proved-elsewhere) $(MUTANT_PROVED); \
	status=$$?; for proof in $(CHECKED_PROOFS); do [ "$$(cat $$proof 2> /dev/null)" = 0 ] || status=1; done; \
	$(call STAGE_END,mutant-checks,$$status); exit $$status

# The copies of the RTL and their builds and images go once the outcomes are
# written, and their logs and results stay
MUTANT_IDS = $(shell awk -F, '{sub(/\r$$/, "")} /^[0-9]/ && $$NF == "$(1)" {print $$1}' dv/mutants/mutants.csv)
MUTANT_BUILD_DIRS := rtl build/vbin build/vectors build/main-cache

$(BUILD)/mutants/%.done: FORCE
	@mkdir -p $(@D)
	@$(PYTHON) dv/mutants/run.py $(MUTANT_ARGS) --work-dir $(BUILD)/mutants --tests $* \
	  --run-only > $(@D)/$*.log 2>&1; echo "mutants of $*: exit $$?" | tee $@
	@rm -rf $(foreach c,shared_$* $(call MUTANT_IDS,$*),$(addprefix $(@D)/$(c)/,$(MUTANT_BUILD_DIRS)))

# One row on a copy of its own, which stays for a look (make mutant-row-041)
mutant-row-%: FORCE
	$(PYTHON) dv/mutants/run.py $(MUTANT_ARGS) --work-dir $(BUILD)/mutant-rows --ids $* --no-shared \
	  --known dv/known_issues.txt --proved-elsewhere $(MUTANT_PROVED)

# The work folder of a proof that passes goes (about 400 MB), and its logs
# stay. That of a failed proof is kept for a look.
$(BUILD)/equiv/%.status: FORCE
	@mkdir -p $(@D)
	@$(PYTHON) dv/mutants/equiv.py --ids $* --work-dir $(BUILD)/equiv --jobs $(EQUIV_JOBS) \
	  > $(@D)/$*.log 2>&1; echo $$? > $@; echo "proof of mutant $*: exit $$(cat $@)"
	@if [ "$$(cat $@)" = 0 ]; then rm -rf $(@D)/$*/eqy $(@D)/$*/mutant; fi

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
               engine1=g_engine[1] bf=u_bf output=u_output

synth:
	@mkdir -p $(BUILD)/synth/$(SYNTH_TOP)
	$(call SYNTH_RUN,$(SYNTH_F),$(SYNTH_TOP),$(BUILD)/synth/$(SYNTH_TOP),$(SYNTH_PARAMS))
	@$(call SYNTH_REPORT,$(BUILD)/synth/$(SYNTH_TOP),$(SYNTH_TOP),$(if $(filter lsh_top,$(SYNTH_TOP)),$(SYNTH_UNITS)))

# The block netlist that make gate simulates, synthesized again whenever an
# RTL file or the constraints are newer than it
BLOCK_NETLIST := $(BUILD)/synth/lsh_top/lsh_top.v
RTL_SOURCES   := $(shell find rtl -name '*.sv' -o -name '*.f') syn/lsh_top.sdc

$(BLOCK_NETLIST): $(RTL_SOURCES)
	@$(MAKE) --no-print-directory synth SYNTH_TOP=lsh_top SYNTH_F=$(TOP_F) SYNTH_PARAMS=

# =============================================================================
# Place and route, unit by unit (outside CI)
# =============================================================================

# Each unit runs whole at full size, but for these. lsh_sched (83,527
# cells) runs with 16 queues and lsh_retry (82,838 cells) with 8 slots,
# the size branches LSH_16_QUEUES and LSH_8_SLOTS of lsh_pkg, which bring
# them to 48,650 and 45,282 cells. The engine (about 370,000 cells) runs as its
# parts: lsh_dec_ctrl, lsh_dec_tables, lsh_dec_unload and lsh_dec_records
# whole, lsh_llrmap with LANES cut from 256 to 128 (3,807 ports at 256
# lanes pass the pin room of its die), lsh_dec_datapath with LANES cut to
# 64 (at 128 lanes, 168,047 cells, global routing stayed over capacity),
# and lsh_dec_update, which holds the Q FIFO, with LANES cut to 128
# (38,428 cells). PNR_<unit>
# gives the top module, then its parameters as NAME=VALUE and the define
# of a package size branch by its bare name. The engine also runs whole
# with LANES cut to 64 (107,748 cells), so that the glue between its parts
# is timed. The first-pass engine lsh_bf runs whole, 129,805 cells in
# synthesis and 35 fakeregfile_128x64 macros.
# lsh_top runs whole at reduced sizes, 8 queues and 16 slots (the size
# branch LSH_REDUCED_TOP) with 16 lanes in each engine, 185,012 cells, so
# that the paths between units are timed. At 8 slots the codeword buffer
# maps to 144 small macros, whose rows left global routing over capacity.
# It stays out of the default list while its equivalence gives no answer.
PNR_RUNS  := intake sched retry assembler cwbuf output regs \
             engine_ctrl engine_tables engine_llrmap engine_unload engine_datapath \
             engine_records engine_update engine bf top
PNR_UNITS ?= $(filter-out top,$(PNR_RUNS))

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
PNR_engine_datapath := lsh_dec_datapath LANES=64
PNR_engine_records  := lsh_dec_records
PNR_engine_update   := lsh_dec_update LANES=128
PNR_engine          := lsh_engine LANES=64
PNR_bf              := lsh_bf
PNR_top             := lsh_top LSH_REDUCED_TOP LANES=16

PNR_DIR   = $(abspath $(BUILD)/pnr/$(1))

# The engine's parts and the units that need no other unit's modules are
# synthesized from their own file lists, so that a change to another unit
# leaves their runs standing
PNR_F_engine_ctrl     := pnr/engine.f
PNR_F_engine_tables   := pnr/engine.f
PNR_F_engine_llrmap   := pnr/engine.f
PNR_F_engine_unload   := pnr/engine.f
PNR_F_engine_datapath := pnr/engine.f
PNR_F_engine_records  := pnr/engine.f
PNR_F_engine_update   := pnr/engine.f
PNR_F_engine          := pnr/engine.f
PNR_F_bf              := rtl/bf/bf.f
PNR_F_sched           := pnr/sched.f
PNR_F_assembler       := pnr/assembler.f
PNR_F_cwbuf           := pnr/cwbuf.f
PNR_F = $(or $(PNR_F_$(1)),$(TOP_F))

# The equivalence checker gives no answer on lsh_top at reduced sizes
# (tools/README.rst), so that run is proved instead by sequential
# equivalence of AIGER models of the RTL and the routed netlist, written by
# Yosys and compared by ABC's dsec (pnr/aig_equiv.py).
# $(1) file list, $(2) top, $(3) top parameters and defines, $(4) routed
# netlist, $(5) working folder
PNR_AIG_EQUIV  := top
AIG_EQUIV_TIME ?= 3600
AIG_EQUIV_RUN   = rm -rf $(5) && mkdir -p $(5) \
                  && $(PYTHON) pnr/aig_equiv.py --top $(2) --list $(1) --macros rtl/macros/macros_sim.f \
                     $(foreach p,$(3),--param $(p)) --netlist $(4) \
                     $(foreach l,$(SLOW_LIBS),--cell-lib $(l)) $(foreach l,$(MACRO_LIBS),--macro-lib $(l)) \
                     --work $(5) --timeout $(AIG_EQUIV_TIME) > $(5)/equiv.log 2>&1; \
                  status=$$?; echo "equivalence exit $$status" > $(5)/result; exit $$status
PNR_TOP   = $(firstword $(PNR_$(1)))
PNR_PARAM = $(wordlist 2,9,$(PNR_$(1)))

pnr: $(foreach u,$(PNR_UNITS),$(BUILD)/pnr/$(u)/done)
	$(PYTHON) pnr/check_reports.py $(foreach u,$(PNR_UNITS),$(call PNR_DIR,$(u)))

# A unit's steps run on when one fails, and check_reports.py judges them all
$(BUILD)/pnr/%/done: FORCE
	@rm -rf $(call PNR_DIR,$*) && mkdir -p $(call PNR_DIR,$*)/synth
	$(call SYNTH_RUN,$(call PNR_F,$*),$(call PNR_TOP,$*),$(call PNR_DIR,$*)/synth,$(call PNR_PARAM,$*),--stages $(call PNR_DIR,$*)/synth/stages)
	@date +%s > $(call PNR_DIR,$*)/start
	-$(call PNR_RUN,$*,$(call PNR_DIR,$*),$(call PNR_TOP,$*),$(call PNR_DIR,$*)/synth/$(call PNR_TOP,$*).v); \
	  echo $$? > $(call PNR_DIR,$*)/layout.status
	@echo $$(( $$(date +%s) - $$(cat $(call PNR_DIR,$*)/start) )) > $(call PNR_DIR,$*)/layout.seconds
	-if [ "$$(cat $(call PNR_DIR,$*)/layout.status)" = 0 ]; then \
	  $(if $(filter $*,$(PNR_AIG_EQUIV)), \
	    $(call AIG_EQUIV_RUN,$(call PNR_F,$*),$(call PNR_TOP,$*),$(call PNR_PARAM,$*),$(call PNR_DIR,$*)/results/asap7/$*/base/6_final.v,$(call PNR_DIR,$*)/equiv), \
	    $(call EQUIV_RUN,$(call PNR_F,$*),$(call PNR_TOP,$*),$(call PNR_PARAM,$*),$(call PNR_DIR,$*)/results/asap7/$*/base/6_final.v,$(call PNR_DIR,$*)/synth/stages,$(call PNR_DIR,$*)/equiv)); \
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
                 formal/sched_fp_wdrr.sby formal/retry_jobs.sby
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

# =============================================================================
# Release checks (outside CI)
# =============================================================================

# Checks that a release passes beside those of CI. make gate synthesizes the
# block first where its netlist is older than the RTL. The long runs of make
# test LONG=1 and the accuracy targets run on their own.
release: lint-layouts model gate pnr mutants

# =============================================================================
# Continuous integration
# =============================================================================

# make ci runs two lanes and two phases, each a make of its own, and they
# share the job slots. The long lane builds the Verilator testbench of
# top_read_lost at normal priority and runs the test at the first free job
# slot after that build, and the proof lane runs the proof of mutant 007
# beside it. Phase one makes every other Verilator build, the vectors of
# every test and the first run of each main-simulator image. Phase two holds
# every other job and starts once phase one and the long build are done.
# make -j starts a job only when its turn in the list comes round, however
# long ago its inputs were made, so a run listed behind a build still in
# progress would wait for the whole list. In phase two nothing waits on
# another make, and the jobs start in list order: the other mutant proofs
# and the mutant runs, the formal proofs, the slow tests, lint, elaboration,
# then the other tests. Both phases run under nice, so that the two lanes
# keep their cores.
CI_NICE  ?= nice -n 10
CI_START ?=
STAGES   := $(BUILD)/stages

# The proof of mutant 007 splits into 4,873 partitions and took about 20
# minutes on a loaded machine, so it gets a lane of its own from the start.
# The other proofs and the mutant runs, those with the most runs first, lead
# phase two.
CI_PROOFS    ?= no
LONG_PROOFS  := $(if $(filter yes,$(CI_PROOFS)),$(filter $(BUILD)/equiv/007.status,$(MUTANT_PROOFS)))
MUTANT_ORDER := sched_retry stall_random engine_hard engine_soft
CI_MUTANTS   := $(if $(filter yes,$(CI_PROOFS)),$(filter-out $(LONG_PROOFS),$(MUTANT_PROOFS))) \
                $(foreach t,$(filter $(MUTANT_TESTS),$(MUTANT_ORDER)) $(filter-out $(MUTANT_ORDER), \
                $(MUTANT_TESTS)),$(BUILD)/mutants/$(t).done)

# CI keeps its CPU time below 10,000 s, so that a machine of two cores ends
# it within the two hours CI is given. Every test runs in Verilator, whose
# runs also give the coverage, and the main simulator runs the unit tests,
# the top-level tests of CI_MAIN_TOP and the mutant runs. The main-simulator
# runs of the other top-level tests are made by make test, and the
# equivalence proofs of the mutant table by make mutants, both outside CI
# (make release).
CI_MAIN_TOP   := top_smoke top_e2e_wear top_rb_wear
CI_MAIN_TESTS := $(UNIT_TESTS) $(filter $(CI_MAIN_TOP),$(BLOCK_TESTS))
CI_RESULTS    := $(RESULTS)/models.python $(foreach t,$(TESTS),$(foreach s,$(SIMS), \
                 $(if $(or $(filter verilator,$(s)),$(filter $(t),$(CI_MAIN_TESTS))),$(RESULTS)/$(t).$(s))))

# The image leaders among the main-simulator runs of CI
$(foreach t,$(filter $(CI_MAIN_TESTS),$(LEADER_ORDER)),$(if $($(t)_RANDOM_INIT)$(CI_LEADER_OF_$(call \
  MAIN_KEY,$(t))),,$(eval CI_LEADER_OF_$(call MAIN_KEY,$(t)) := $(t))))
CI_MAIN_LEADERS := $(sort $(foreach t,$(CI_MAIN_TESTS),$(if $($(t)_RANDOM_INIT),, \
                   $(CI_LEADER_OF_$(call MAIN_KEY,$(t))))))

# Phase one
CI_BUILDS  := $(if $(filter verilator,$(SIMS)),$(filter-out $(LONG_VBUILDS),$(VBUILDS)))
CI_TESTS   := $(filter $(TESTS),$(SLOW_TESTS)) $(filter-out $(SLOW_TESTS),$(BLOCK_TESTS) $(UNIT_TESTS))
CI_LEADS   := $(if $(filter main,$(SIMS)),$(foreach t,$(CI_TESTS),$(if $(filter $(t),$(CI_MAIN_LEADERS)), \
              $(RESULTS)/$(t).main)))
CI_VECTORS := $(filter-out $(LONG_DEPS),$(foreach t,$(MAIN_LEADERS),$($(t)_DEPS)) \
              $(sort $(foreach t,$(TESTS),$($(t)_DEPS))))

# Phase two, by test, in Verilator and, for the tests of CI_MAIN_TESTS, in
# the main simulator
CI_TEST_RUNS   = $(filter-out $(LONG_RUNS) $(CI_LEADS),$(filter $(CI_RESULTS),$(foreach t,$(1), \
                 $(foreach s,$(SIMS),$(RESULTS)/$(t).$(s)))))
CI_SLOW_RUNS  := $(call CI_TEST_RUNS,$(filter $(TESTS),$(SLOW_TESTS)))
CI_OTHER_RUNS := $(call CI_TEST_RUNS,$(filter-out $(SLOW_TESTS),$(CI_TESTS))) $(RESULTS)/models.python

# Each image of the main simulator goes once every run of its file list and
# top is done, which keeps the peak disk use down
define MAIN_DROP
ci-drop-main-$(1): $(filter-out $(CI_LEADS),$(foreach t,$(CI_MAIN_TESTS),$(if $($(t)_RANDOM_INIT),,$(if \
                   $(filter $(call MAIN_KEY,$(1)),$(call MAIN_KEY,$(t))),$(RESULTS)/$(t).main))))
	@rm -rf $(call MAIN_SIM_CACHE_DIR,$($(1)_FILES),$($(1)_TOP))
endef
$(foreach t,$(CI_MAIN_LEADERS),$(eval $(call MAIN_DROP,$(t))))
CI_DROPS := $(if $(filter main,$(SIMS)),$(CI_MAIN_LEADERS:%=ci-drop-main-%))

# End of a stage of CI: $(1) stage, $(2) exit status. A dry run writes none.
CI_STAGES ?=
STAGE_END  = $(if $(and $(CI_STAGES),$(if $(findstring n,$(firstword -$(MAKEFLAGS))),,yes)), \
             echo "$$(date +%s) $(2)" > $(CI_STAGES)/$(1),true)

# Stages whose status decides the run
CI_STAGE_NAMES := long-build long-runs long-proofs build-phase block-builds run-phase lint elab \
                  formal mutant-checks test-report coverage-report

.PHONY: ci-start ci-long-build ci-long ci-long-proofs ci-build ci-build-jobs ci-run ci-run-jobs \
        block-builds drop-main-cache test-report coverage-report

ci ci-start ci-long-build ci-long ci-long-proofs ci-build ci-run: CI_STAGES = $(STAGES)

# The verdict of the mutants waits for the long proofs, so it comes last
ci: ci-long ci-long-proofs ci-run
	@$(MAKE) --no-print-directory -k mutant-checks drop-main-cache test-report coverage-report \
	  MUTANTS_DONE='$(MUTANT_PROOFS) $(MUTANT_RUNS)' CI_STAGES=$(STAGES)
	@status=0; for stage in $(CI_STAGE_NAMES); do \
	  [ "$$(cut -d ' ' -f 2 $(STAGES)/$$stage 2> /dev/null)" = 0 ] || status=1; done; exit $$status

# Stage times count from CI_START, where .ci/run gives it. The union lists
# of the shared builds are written before the lanes and phases start, so
# that no two makes write one list at once.
ci-start: $(SHARED_LIST_FILES)
	@rm -rf $(STAGES) && mkdir -p $(STAGES)
	@echo $(or $(CI_START),$$(date +%s)) > $(STAGES)/start

# Each make of CI writes its end and status, and ci fails on any that failed
# or did not end
ci-long-build: ci-start
	@$(if $(strip $(LONG_DEPS) $(LONG_VBUILDS)),$(MAKE) --no-print-directory $(LONG_DEPS) $(LONG_VBUILDS) \
	  VERILATOR_TIDY=1,true); status=$$?; \
	for build in $(LONG_VBUILDS); do [ -x $$build ] || status=1; done; \
	$(call STAGE_END,long-build,$$status)

ci-long: ci-long-build
	@$(if $(LONG_RUNS),$(MAKE) --no-print-directory $(LONG_RUNS) VERILATOR_BUILT='$(LONG_VBUILDS)',true); \
	$(call STAGE_END,long-runs,$$?)

ci-long-proofs: ci-start
	@$(if $(LONG_PROOFS),$(MAKE) --no-print-directory $(LONG_PROOFS),true); \
	$(call STAGE_END,long-proofs,$$?)

ci-build: ci-start
	@$(CI_NICE) $(MAKE) --no-print-directory -k ci-build-jobs VERILATOR_BUILT='$(LONG_VBUILDS)' \
	  VERILATOR_TIDY=1 CI_STAGES=$(STAGES); $(call STAGE_END,build-phase,$$?)

ci-build-jobs: block-builds $(CI_VECTORS) $(CI_LEADS) $(CI_BUILDS)

ci-run: ci-build ci-long-build
	@$(CI_NICE) $(MAKE) --no-print-directory -k ci-run-jobs VERILATOR_BUILT='$(VBUILDS)' \
	  VERILATOR_TIDY=1 CI_STAGES=$(STAGES); $(call STAGE_END,run-phase,$$?)

ci-run-jobs: $(CI_MUTANTS) ci-stage-formal $(CI_SLOW_RUNS) ci-stage-lint ci-stage-elab $(CI_OTHER_RUNS) \
             $(CI_DROPS)

# A check in a make of its own, which keeps its end time
ci-stage-%:
	@$(MAKE) --no-print-directory $*; status=$$?; $(call STAGE_END,$*,$$status); exit $$status

# The block builds that this make makes, and the end of the last
block-builds: $(if $(filter verilator,$(SIMS)),$(filter-out $(VERILATOR_BUILT),$(BLOCK_VBUILDS)))
	@status=0; for build in $^; do [ -x $$build ] || status=1; done; \
	$(call STAGE_END,block-builds,$$status); exit $$status

drop-main-cache:
	rm -rf $(MAIN_SIM_CACHE)

# The test count and coverage of the results in place, without running anything
test-report:
	@sh dv/summary.sh dv/known_issues.txt $(CI_RESULTS); status=$$?; $(call STAGE_END,test-report,$$status); exit $$status

coverage-report:
	@$(COVERAGE_RUN) > $(BUILD)/coverage.log 2>&1; status=$$?; cat $(BUILD)/coverage.log; \
	$(call STAGE_END,coverage-report,$$status); exit $$status

clean:
	rm -rf $(BUILD)

FORCE:
