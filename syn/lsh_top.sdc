# =============================================================================
# lsh_top.sdc : clock and port timing
# =============================================================================

# ASAP7 times in picoseconds
set period      2353
set in_max      [expr {$period * 0.30}]
set in_min      [expr {$period * 0.05}]
set out_max     [expr {$period * 0.30}]
set out_min     [expr {$period * 0.05}]

create_clock -name clk -period $period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]

# Data ports
set_input_delay  -max $in_max  -clock clk $data_inputs
set_input_delay  -min $in_min  -clock clk $data_inputs
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

# The reset is synchronized inside, so its input path is not timed
set_false_path -from [get_ports rst_n]
