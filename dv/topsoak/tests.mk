# =============================================================================
# tests.mk : mixed-feature soak test of the top level
# =============================================================================

SOAK_VECTORS := $(BUILD)/vectors/topsoak
SOAK_MODEL   := dv/model/lsh_soak_tests.py dv/model/lsh_cfg_tests.py dv/model/lsh_top_tests.py \
                dv/model/lsh_system.py dv/model/lsh_code.py dv/model/lsh_decoder.py \
                dv/tests/cases/code_table.hex

$(SOAK_VECTORS)/%/program.txt: $(SOAK_MODEL)
	$(PYTHON) dv/model/lsh_soak_tests.py $* $(@D)

# One soak run: $(1) test name, $(2) seed of the model and the testbench
define SOAK_RUN
$(1)_FILES := dv/topsoak/tb_lsh_topsoak.f
$(1)_TOP   := tb_lsh_topcfg
$(1)_ARGS  := +vectors=$(SOAK_VECTORS)/$(1) +seed=$(2) +watchdog=1000000
$(1)_DEPS  := $(SOAK_VECTORS)/$(1)/program.txt
endef

# =============================================================================
# CI set
# =============================================================================

TESTS += top_soak_mixed
$(eval $(call SOAK_RUN,top_soak_mixed,51))

# 85% stalls and reads of 200 to 6,000 cycles, the seed that caught a sense
# packet still running past the hold before the parity load
TESTS += top_soak_mixed_s58
$(eval $(call SOAK_RUN,top_soak_mixed_s58,58))

# =============================================================================
# Other seeds, outside the test list: make sim T=top_soak_mixed_sN SOAK_SEEDS=N
# =============================================================================

SOAK_SEEDS ?=
$(foreach s,$(SOAK_SEEDS),$(eval $(call SOAK_RUN,top_soak_mixed_s$(s),$(s))))
