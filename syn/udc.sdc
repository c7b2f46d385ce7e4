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
# At the top rst_n reaches only the reset synchronizer, which releases it on the clock.
# A unit's rst_n is driven by that synchronizer and reaches every flop, so there it keeps
# the input delays above and its release is timed by the recovery and removal checks.
# Synthesis turns those checks off, because its reset nets are not yet buffered.
set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0 && [current_design] eq "udc_top"} {
  set_false_path -from $reset_ports
}
