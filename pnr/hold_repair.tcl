# =============================================================================
# hold_repair.tcl : hold repair past the default buffer limit
# =============================================================================

# With 50 ps of clock uncertainty, every flop whose enable loops its own Q
# back to D misses hold at BC by 10 to 30 ps. These run to several thousand
# endpoints, past the buffer limit of the repair in the CTS step (RSZ-0508),
# so the repair is run again here with a higher limit. Units with wide input
# buses into flops need more, because their clock trees reach 300 ps and
# more while the inputs arrive at 118 ps, so the limit is the instance count.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
