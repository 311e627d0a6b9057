# =============================================================================
# hold_repair.tcl : hold repair past the default buffer limit
# =============================================================================

# With 50 ps of clock uncertainty, every flop whose enable loops its own Q
# back to D misses hold at BC by 10 to 30 ps. These run to several thousand
# endpoints, past the buffer limit of the repair in the CTS step (RSZ-0508),
# so the repair is run again here with a higher limit.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
