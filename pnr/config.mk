# =============================================================================
# config.mk : place and route settings for every unit
# =============================================================================

PNR_HOME  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_HOME := $(abspath $(PNR_HOME)/..)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

# DESIGN_NAME, DESIGN_NICKNAME and SYNTH_NETLIST_FILES come from the make call,
# one unit at a time
export PLATFORM            = asap7
export DESIGN_NAME        ?= lsh_intake
export DESIGN_NICKNAME    ?= $(DESIGN_NAME)
export SDC_FILE            = $(REPO_HOME)/syn/lsh_top.sdc

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------

# Every macro with a model in rtl/macros, so a new kind needs no edit here
MACRO_NAMES := $(basename $(notdir $(shell sed -e 's/\#.*//' $(REPO_HOME)/rtl/macros/macros_sim.f)))
MACRO_HOME   = $(FLOW_HOME)/platforms/$(PLATFORM)

# Abstracts copied with the M4 pin strip closed, see macro_lefs.py
MACRO_LEF_DIR   = $(or $(WORK_HOME),.)/macro_lefs
MACRO_LEF_COPY := $(shell python3 $(PNR_HOME)/macro_lefs.py $(MACRO_LEF_DIR) \
                    $(foreach m,$(MACRO_NAMES),$(MACRO_HOME)/lef/$(m).lef) || echo failed)
ifneq ($(MACRO_LEF_COPY),)
  $(error macro_lefs.py failed)
endif

export ADDITIONAL_LEFS  = $(foreach m,$(MACRO_NAMES),$(MACRO_LEF_DIR)/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(MACRO_NAMES),$(MACRO_HOME)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2

# Pairs of macros with their pin edges on open channels, placed before the
# macro placer runs
export MACRO_PLACEMENT_TCL = $(PNR_HOME)/macro_place.tcl

# The fakeram7 and fakeregfile macros have no layout
export GDS_ALLOW_EMPTY  = fake.*

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------

# Hold is repaired to 20 ps, because extraction after the route takes a few
# ps from the slack that the repair saw on its estimate
export HOLD_SLACK_MARGIN = 20
export POST_CTS_TCL      = $(PNR_HOME)/hold_repair.tcl

export CORE_UTILIZATION ?= 30
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY    ?= 0.55

# Units with more ports than a 30% die has pin places on its edge get a
# larger die. Pin places at 30% and ports:
#   engine_llrmap    2,752 places   2,783 ports
#   engine_records   5,768 places  10,763 ports
ifeq ($(DESIGN_NICKNAME),engine_llrmap)
  export CORE_UTILIZATION = 20
endif
ifeq ($(DESIGN_NICKNAME),engine_records)
  export CORE_UTILIZATION = 6
endif

# -----------------------------------------------------------------------------
# Port timing
# -----------------------------------------------------------------------------

# syn/lsh_top.sdc times the ports of a layout run from the clock arrival at a
# flop of the run's own tree, and synthesis from the ideal edge
export PORT_DELAY_REFERENCE = 1

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

# Slack of each corner on the extracted layout, read by pnr/check_reports.py
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/corner_report.tcl

export NUM_CORES ?= 3
