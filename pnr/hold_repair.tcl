# =============================================================================
# hold_repair.tcl : hold repair past the default buffer limit
# =============================================================================

# Units with wide input buses into flops can need more hold buffers than the
# repair in the CTS step may add (RSZ-0508), because their clock trees reach
# 300 ps and more while the inputs arrive at 118 ps. The repair is therefore
# run again here with the instance count as the limit.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
