# =============================================================================
# lsh_top.sdc : clock and port timing
# =============================================================================

# ASAP7 times in picoseconds
set period  2353
set in_max  [expr {$period * 0.30}]
set in_min  0
set out_max [expr {$period * 0.30}]
set out_min 0

# The minimum delays of the units must compose. An input can come straight
# from a flop of the neighbouring unit, with only its clock-to-Q after the
# edge, so the input minimum is 0 and assumes nothing of the driver. An
# output minimum of 0 demands that an output holds until the edge, which is
# what the receiving unit assumes of its input.

create_clock -name clk -period $period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]

# Hold has an uncertainty of its own. A hold check launches and captures on
# the same clock edge, so jitter drops out, and after the clock tree step the
# skew is timed on the propagated tree. The 10 ps left covers the error of
# that skew at the fast corner, about half a clock buffer delay there. The
# 50 ps of setup on hold would cost thousands of hold buffers.
set_clock_uncertainty -hold 10 [get_clocks clk]

# Port timing reference
#
# In the chip the ports are driven and read by flops behind a clock tree of
# their own, as deep as this one. A layout run (PORT_DELAY_REFERENCE set in
# pnr/config.mk) therefore times the port delays from the clock arrival at a
# flop of its own, the first register that is no macro. Before the tree is
# built that arrival is the ideal edge, so each port keeps its budget, and
# after it the arrival follows the built tree at each corner. A virtual clock
# with one figure of insertion delay as its latency was tried first, and the
# outputs of the whole block missed BC hold by 48 ps, because the tree at BC
# is half as deep as at WC. Synthesis times the ports from the ideal edge.
set port_reference {}
if {[info exists ::env(PORT_DELAY_REFERENCE)] && $::env(PORT_DELAY_REFERENCE)} {
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if {![string match fake* [get_property [get_property $pin instance] ref_name]]} {
      set port_reference [list -reference_pin $pin]
      break
    }
  }
}

# Data ports, every input but the clock and the reset
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}

set_input_delay  -max $in_max  -clock clk {*}$port_reference $data_inputs
set_input_delay  -min $in_min  -clock clk {*}$port_reference $data_inputs
set_output_delay -max $out_max -clock clk {*}$port_reference [all_outputs]
set_output_delay -min $out_min -clock clk {*}$port_reference [all_outputs]

# Reset
#
# rst_n is an asynchronous input with no input delay. Its assertion needs no
# timing, and its release reaches the flops only through the two-flop
# synchronizer at the top (lsh_reset_sync), whose output is timed from its
# own register. In a unit run the port stands for that synchronizer output,
# which is an unbuffered net of thousands of loads until the flow builds its
# tree, so its recovery and removal are left out of the port timing here.
set_false_path -from [get_ports rst_n]
