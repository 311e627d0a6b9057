# =============================================================================
# flow.mk : simulator, synthesis and elaboration commands
# =============================================================================

POPPY   ?= poppy
GATESYN ?= gatesyn

MACRO_MODELS = $(shell sed -e 's/\#.*//' rtl/macros/macros_sim.f 2>/dev/null)

# Main simulator: $(1) file list, $(2) top, $(3) plusargs, $(4) module
# started from a random two-state value
MAIN_SIM_RUN = $(POPPY) sim -f $(1) --top $(2) --seed $(SEED) $(3) \
               $(if $(4),--two-state=random:$(SEED) --two-state-module $(4))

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

# Slow-corner cell libraries, macros last because the first sets the time unit
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS = $(foreach g,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
              OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz \
              SEQ_RVT_SS_nldm_220123.lib,$(ASAP7_LIB_DIR)/asap7sc7p5t_$(g))
MACRO_LIBS = $(foreach m,$(basename $(notdir $(MACRO_MODELS))),$(ASAP7_LIB_DIR)/$(m).lib)

# $(1) file list, $(2) top, $(3) output folder
SYNTH_RUN = $(GATESYN) --top $(2) $(foreach l,$(SLOW_LIBS) $(MACRO_LIBS),--lib $(l)) \
            $(foreach m,$(basename $(notdir $(MACRO_MODELS))),--blackbox $(m)) \
            --sdc syn/lsh_top.sdc --threads $(shell nproc) --same-polarity \
            -o $(3)/$(2).v $(MACRO_MODELS) -f $(1) > $(3)/synth.log 2>&1 \
            || { tail -n 40 $(3)/synth.log; exit 1; }
