# =============================================================================
# tests.mk : intake tests
# =============================================================================

TESTS += intake
intake_FILES := dv/intake/intake.f
intake_TOP   := tb_intake
intake_ARGS  := +seed=1

TESTS += intake_seed7
intake_seed7_FILES := dv/intake/intake.f
intake_seed7_TOP   := tb_intake
intake_seed7_ARGS  := +seed=7
