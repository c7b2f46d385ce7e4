set top $::env(SYN_TOP)
set out $::env(SYN_OUT)

# The standard cells come first, so their picosecond units apply.
foreach lib [concat $::env(SYN_STD_LIBS) $::env(SYN_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $out/$top.v
link_design $top
read_sdc $::env(SYN_SDC)

# Resets are unbuffered before placement, so only data pins are timed.
set sta_recovery_removal_checks_enabled 0

report_checks -path_delay max -group_path_count 5 -fields {slew cap input_pins fanout} \
  -digits 1 > $out/setup.rpt
report_checks -path_delay min -group_path_count 5 -digits 1 > $out/hold.rpt
report_check_types -max_slew -max_capacitance -violators > $out/drv.rpt

puts "SETUP"
report_worst_slack -max -digits 1
report_tns -max -digits 1
puts "HOLD"
report_worst_slack -min -digits 1
