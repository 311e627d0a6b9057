# =============================================================================
# clock_tree_report.tcl : insertion delay of the built clock tree
# =============================================================================

# The latest clock arrival at each register clock pin is taken, which is that
# of the WC corner, and report_clock_latency adds the least arrival of all
set tree_file [open $::env(REPORTS_DIR)/4_clock_tree.rpt w]
puts $tree_file "design $::env(DESIGN_NAME)"

# Flops and macros apart
foreach kind {flops macros} {
  set count 0
  set total 0.0
  set least 1e30
  set most -1e30
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set master [get_property [get_property $pin instance] ref_name]
    set is_macro [string match fake* $master]
    if {($kind eq "macros") != $is_macro} {
      continue
    }
    set arrival [get_property $pin arrival_max_rise]
    if {$arrival eq "" || $arrival eq "INF" || $arrival eq "-INF"} {
      continue
    }
    incr count
    set total [expr {$total + $arrival}]
    set least [expr {min($least, $arrival)}]
    set most  [expr {max($most, $arrival)}]
  }
  if {$count > 0} {
    puts $tree_file [format "%s count %d min %.1f mean %.1f max %.1f" \
      $kind $count $least [expr {$total / $count}] $most]
  } else {
    puts $tree_file "$kind count 0"
  }
}
close $tree_file

report_clock_latency -clocks clk >> $::env(REPORTS_DIR)/4_clock_tree.rpt
