# =============================================================================
# hold_repair.tcl : hold repair past the default buffer limit
# =============================================================================

# Insertion delay of the tree just built
source [file join [file dirname [info script]] clock_tree_report.tcl]

# Units with wide input buses into flops can need more hold buffers than the
# repair in the CTS step may add (RSZ-0508), because the clock tree of a
# macro unit is skewed by 150 ps and more. The repair is therefore run again
# here with the instance count as the limit.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
