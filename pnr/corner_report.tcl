# =============================================================================
# corner_report.tcl : slack of each corner and instance counts
# =============================================================================

# Runs at the end of the final report step, on the extracted parasitics
set report_file $::env(REPORTS_DIR)/6_corners.rpt
set report [open $report_file w]

puts $report "design $::env(DESIGN_NAME)"
puts $report "routed [design_is_routed]"

# Slack by corner
foreach corner $::env(CORNERS) {
  set setup_wns [worst_slack -max -corner $corner]
  set setup_tns [total_negative_slack -max -corner $corner]
  set hold_wns  [worst_slack -min -corner $corner]
  set hold_tns  [total_negative_slack -min -corner $corner]
  puts $report [format "corner %s setup_wns %.1f setup_tns %.1f hold_wns %.1f hold_tns %.1f" \
    $corner $setup_wns $setup_tns $hold_wns $hold_tns]
}

# Instances, fill, taps and other physical-only cells left out
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
set macro_area 0.0
set hold_buffers 0
set block [ord::get_db_block]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  incr cells
  if {[regexp {^hold[0-9]+$} [$inst getName]]} {
    incr hold_buffers
  }
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + [ord::dbu_to_microns [$master getWidth]] \
                                        * [ord::dbu_to_microns [$master getHeight]]}]
  }
}
set die [$block getDieArea]
set die_area [expr {[ord::dbu_to_microns [$die dx]] * [ord::dbu_to_microns [$die dy]]}]
puts $report [format "cells %d macros %d macro_area %.2f die_area %.2f" \
  $cells $macros $macro_area $die_area]

# Buffers of the hold repair, which names each one hold and a number
puts $report "hold_buffers $hold_buffers"
close $report

# Worst paths of each corner
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -group_path_count 3 >> $report_file
  }
}
