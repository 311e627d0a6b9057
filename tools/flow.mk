# =============================================================================
# flow.mk : simulator, synthesis, layout and equivalence commands
# =============================================================================

POPPY   ?= poppy
GATESYN ?= gatesyn
LAYPNR  ?= laypnr
EQCHECK ?= eqcheck

# Threads of synthesis, the router and equivalence
FLOW_THREADS ?= 3

MACRO_MODELS = $(shell sed -e 's/\#.*//' rtl/macros/macros_sim.f 2>/dev/null)
MACRO_NAMES  = $(basename $(notdir $(MACRO_MODELS)))

# Main simulator: $(1) file list, $(2) top, $(3) plusargs, $(4) module
# started from a random two-state value. Poppy keeps the image it compiles in
# the cache folder, and every later run of the same file list, top and options
# loads it and only simulates. It checks the sources' file data before it
# loads an image. A run with --two-state compiles on its own and keeps nothing.
# Each file list and top has a folder of its own, so that make ci can remove
# an image once its last run is done. Poppy keeps nothing, and says nothing,
# where the cache folder is missing, so the run makes the folder first.
MAIN_SIM_CACHE     ?= $(BUILD)/main-cache
MAIN_SIM_CACHE_DIR  = $(MAIN_SIM_CACHE)/$(2)@$(subst /,+,$(1))
MAIN_SIM_RUN = mkdir -p $(call MAIN_SIM_CACHE_DIR,$(1),$(2)) \
               && $(POPPY) sim --cache $(call MAIN_SIM_CACHE_DIR,$(1),$(2)) -f $(1) --top $(2) \
                  --seed $(SEED) $(3) $(if $(4),--two-state=random:$(SEED) --two-state-module $(4))

# Log lines of a failed compile or elaboration, as Poppy prints them before
# any run ("FILE:LINE: error:" or "poppy: error:"). The running test reports
# its failures as "ERROR:" and "FATAL:" lines, and a testbench may print
# "CYCLE: error:" for a failed check, so the pattern asks for a file and line.
MAIN_SIM_BUILD_ERROR_RE := ^(poppy|\S+:[0-9]+(:[0-9]+)?): error:

# The simulator's own name works as SIM= too
$(RESULTS)/%.poppy: $(RESULTS)/%.main
	@cp $< $@
	@cp $<.log $@.log

# $(1) file list, $(2) top, $(3) output folder
ELAB_RUN = $(GATESYN) lint --top $(2) --rules chip --no-latches \
           $(foreach m,$(MACRO_MODELS),--ours $(m)) \
           --lists $(3)/ -f $(1) > $(3)/elab.log 2>&1 \
           || { tail -n 40 $(3)/elab.log; exit 1; }; \
           tail -n 5 $(3)/elab.log

# =============================================================================
# Synthesis
# =============================================================================

# Slow-corner cell libraries, macros last because the first sets the time unit
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_LEF_DIR = $(FLOW_HOME)/platforms/asap7/lef
SLOW_LIBS  = $(foreach g,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
               OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz \
               SEQ_RVT_SS_nldm_220123.lib,$(ASAP7_LIB_DIR)/asap7sc7p5t_$(g))
MACRO_LIBS = $(foreach m,$(MACRO_NAMES),$(ASAP7_LIB_DIR)/$(m).lib)

# Top parameters as NAME=VALUE, and a bare NAME as a define, such as a size
# branch of the package
TOP_ARGS = $(foreach p,$(1),$(if $(findstring =,$(p)),-G $(p),-D $(p)))

# $(1) file list, $(2) top, $(3) output folder, $(4) top parameters and
# defines, $(5) more options
SYNTH_RUN = $(GATESYN) --top $(2) $(foreach l,$(SLOW_LIBS) $(MACRO_LIBS),--lib $(l)) \
            $(foreach m,$(MACRO_NAMES),--blackbox $(m)) $(call TOP_ARGS,$(4)) \
            --sdc syn/lsh_top.sdc --threads $(FLOW_THREADS) --same-polarity \
            --stat $(3)/stat.txt $(5) -o $(3)/$(2).v $(MACRO_MODELS) -f $(1) \
            > $(3)/synth.log 2>&1 || { tail -n 40 $(3)/synth.log; exit 1; }

# Figures of a synthesis run: $(1) output folder, $(2) top, $(3) units as
# name=instance path
SYNTH_REPORT = $(PYTHON) tools/synth_report.py --log $(1)/synth.log --netlist $(1)/$(2).v \
               --top $(2) $(foreach l,$(SLOW_LIBS),--lib $(l)) --lef-dir $(ASAP7_LEF_DIR) \
               --macros $(MACRO_NAMES) $(foreach u,$(3),--unit '$(u)')

# =============================================================================
# Layout
# =============================================================================

# Stock OpenROAD-flow-scripts with the router as its OpenROAD. The netlist
# and SDC are laid in as the flow's own synthesis results, and -o keeps the
# flow from synthesizing again.
# $(1) unit, $(2) work folder, $(3) top module, $(4) netlist
PNR_RESULTS = $(2)/results/asap7/$(1)/base
PNR_RUN = mkdir -p $(PNR_RESULTS) && cp $(4) $(PNR_RESULTS)/1_2_yosys.v \
          && cp syn/lsh_top.sdc $(PNR_RESULTS)/1_2_yosys.sdc \
          && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) -C $(2) -f $(FLOW_HOME)/Makefile \
             DESIGN_CONFIG=$(abspath pnr/config.mk) WORK_HOME=$(2) \
             DESIGN_NAME=$(3) DESIGN_NICKNAME=$(1) SYNTH_NETLIST_FILES=$(abspath $(4)) \
             OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(FLOW_THREADS) \
             -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc \
             > $(2)/flow.log 2>&1

# =============================================================================
# Equivalence
# =============================================================================

# The routed netlist against a reference of the RTL, macros compared at
# their pins. The checker refuses inputs in its working folder, so they lie
# one folder below it, and only exit 0 passes. Where the reference holds an
# x (a read past the end of an array), the netlist may take any value there.
# The stages instantiate the macros without declaring them, and eqcheck
# leaves out every stage that it cannot read ("ladder left out"), which left
# the proof of lsh_output unguided and open after 19 minutes. Each stage copy
# therefore gets the box declarations of the reference appended. Past
# about 400 MiB gatesyn 0.19 packs the stages with gzip whatever their
# names, in a short form of its own inside the packed text, and eqcheck 0.14
# reads neither form: a packed stage is refused ("hints not taken" at a byte
# that is no printable ASCII), and an unpacked one stops at the first line of
# the short form ("expected an item or endmodule"). The declarations still
# go inside the packed text, so that a checker that reads packed stages
# finds them, but at the reduced whole block no stage is read and the search
# runs without hints.
# $(1) file list, $(2) top, $(3) top parameters and defines, $(4) routed
# netlist, $(5) synthesis stages folder, $(6) working folder
EQUIV_BUDGET_S ?= 3600
EQUIV_RUN = rm -rf $(6) && mkdir -p $(6)/in \
            && cp $(4) $(6)/in/routed.v && cp -r $(5) $(6)/in/stages \
            && $(GATESYN) ref --top $(2) $(foreach l,$(SLOW_LIBS),--lib $(l)) \
               $(foreach m,$(MACRO_NAMES),--blackbox $(m)) $(call TOP_ARGS,$(3)) \
               -o $(6)/in/ref.v --findings $(6)/in/findings.txt $(MACRO_MODELS) -f $(1) \
               > $(6)/ref.log 2>&1 \
            && if [ -s $(6)/in/ref.v.boxes ]; then \
                 for stage in $(6)/in/stages/*.v $(6)/in/stages/*.v.gz; do \
                   [ -f $$stage ] || continue; \
                   if gzip -t $$stage 2> /dev/null; then \
                     { gzip -dc $$stage; cat $(6)/in/ref.v.boxes; } | gzip > $$stage.tmp \
                       && mv $$stage.tmp $$stage || exit 1; \
                   else cat $(6)/in/ref.v.boxes >> $$stage; fi; \
                 done; \
               fi \
            && { echo "input_paths:"; \
                 echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
                 echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
                 echo "verilog_design1_top: '$(2)'"; \
                 echo "verilog_design2_top: '$(2)'"; \
                 echo "liberty_files: [$(subst $(space),$(comma) ,$(strip $(foreach l,$(SLOW_LIBS),'$(l)')))]"; \
                 echo "mode: replace"; \
                 if grep -q -E '^(x|undriven|full_case|parallel_case) ' $(6)/in/findings.txt; \
                 then echo "golden_x: dont_care"; else echo "golden_x: free"; fi; \
                 echo "coarse_cells: true"; \
                 echo "clock: ['clk']"; \
                 echo "hints: ['in/stages']"; \
                 echo "threads: $(FLOW_THREADS)"; \
                 echo "budget_wall_s: $(EQUIV_BUDGET_S)"; \
                 echo "report_json: report.json"; } > $(6)/job.yaml \
            && cd $(6) && $(EQCHECK) --config job.yaml > equiv.log 2>&1; \
            status=$$?; echo "equivalence exit $$status" > $(6)/result; exit $$status

empty :=
space := $(empty) $(empty)
comma := ,
