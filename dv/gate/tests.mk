# =============================================================================
# tests.mk : gate-level tests of the synthesized block
# =============================================================================

# These run on the netlist of make synth through make gate, never in make test
GATE_NETLIST ?= $(BUILD)/synth/lsh_top/lsh_top.v
GATE_MODELS   = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
                $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_TOP_TB  := dv/top/lsh_tb_pkg.sv dv/top/lsh_desc_bfm.sv dv/top/lsh_nand_bfm.sv \
                dv/top/lsh_dram_bfm.sv dv/top/tb_lsh_top.sv

# Cell models without timing, then the macros, the package and the netlist
$(BUILD)/gate/%.f: FORCE $(GATE_NETLIST)
	@mkdir -p $(@D)
	@test -f $(GATE_NETLIST) || { echo "no netlist $(GATE_NETLIST): run make synth"; exit 1; }
	@{ echo "-nospecify"; for m in $(GATE_MODELS); do echo "-v $$m"; done; \
	   echo "-f rtl/macros/macros_sim.f"; echo "rtl/common/lsh_pkg.sv"; \
	   echo "$(GATE_NETLIST)"; for t in $(GATE_$*_TB); do echo "$$t"; done; } > $@

GATE_top_smoke_TB := $(GATE_TOP_TB)
gate_top_smoke_FILES = $(BUILD)/gate/top_smoke.f
gate_top_smoke_TOP   = tb_lsh_top
gate_top_smoke_ARGS  = $(top_smoke_ARGS)
gate_top_smoke_DEPS  = $(top_smoke_DEPS) $(BUILD)/gate/top_smoke.f

GATE_gate_reset_TB  := dv/gate/tb_gate_reset.sv
gate_gate_reset_FILES = $(BUILD)/gate/gate_reset.f
gate_gate_reset_TOP   = tb_gate_reset
gate_gate_reset_DEPS  = $(BUILD)/gate/gate_reset.f
