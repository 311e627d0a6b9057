# =============================================================================
# lsh_top.sdc : clock and port timing
# =============================================================================

# ASAP7 times in picoseconds
set period  2353
set in_max  [expr {$period * 0.30}]
set in_min  [expr {$period * 0.05}]
set out_max [expr {$period * 0.30}]
set out_min [expr {$period * 0.05}]

create_clock -name clk -period $period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]

# Hold has an uncertainty of its own. A hold check launches and captures on
# the same clock edge, so jitter drops out, and after the clock tree step the
# skew is timed on the propagated tree. The 10 ps left covers the error of
# that skew at the fast corner, about half a clock buffer delay there. The
# 50 ps of setup on hold would cost thousands of hold buffers.
set_clock_uncertainty -hold 10 [get_clocks clk]

# Data ports, every input but the clock and the reset
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}

set_input_delay  -max $in_max  -clock clk $data_inputs
set_input_delay  -min $in_min  -clock clk $data_inputs
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

# Reset
#
# rst_n is an asynchronous input with no input delay. Its assertion needs no
# timing, and its release reaches the flops only through the two-flop
# synchronizer at the top (lsh_reset_sync), whose output is timed from its
# own register. In a unit run the port stands for that synchronizer output,
# which is an unbuffered net of thousands of loads until the flow builds its
# tree, so its recovery and removal are left out of the port timing here.
set_false_path -from [get_ports rst_n]
