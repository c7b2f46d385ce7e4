# CLOCK
set clock_period 1876
create_clock -name clk -period $clock_period [get_ports clk]

# INPUT AND OUTPUT BUDGETS
# Delays are fractions of the period seen outside the block.
set input_max_fraction 0.20
set input_min_fraction 0.05
set output_max_fraction 0.20
set output_min_fraction 0.05

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max [expr {$clock_period * $input_max_fraction}] $data_inputs
set_input_delay -clock clk -min [expr {$clock_period * $input_min_fraction}] $data_inputs
set_output_delay -clock clk -max [expr {$clock_period * $output_max_fraction}] [all_outputs]
set_output_delay -clock clk -min [expr {$clock_period * $output_min_fraction}] [all_outputs]

# ASYNCHRONOUS RESET
# rst_n only reaches the reset synchronizers, which release it on the clock.
set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
