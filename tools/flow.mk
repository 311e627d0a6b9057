# =============================================================================
# flow.mk : simulator, synthesis and elaboration commands
# =============================================================================

POPPY   ?= poppy
GATESYN ?= gatesyn

MACRO_MODELS = $(shell sed -e 's/\#.*//' rtl/macros/macros_sim.f 2>/dev/null)

# $(1) file list, $(2) top, $(3) plusargs
POPPY_RUN = $(POPPY) sim -f $(1) --top $(2) --seed $(SEED) $(3)

# $(1) file list, $(2) top, $(3) output folder
ELAB_RUN = $(GATESYN) lint --top $(2) --rules chip --no-latches \
           $(foreach m,$(MACRO_MODELS),--ours $(m)) \
           --lists $(3)/ -f $(1) > $(3)/elab.log 2>&1 \
           || { tail -n 40 $(3)/elab.log; exit 1; }; \
           tail -n 5 $(3)/elab.log
