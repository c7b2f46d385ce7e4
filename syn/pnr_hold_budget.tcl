# Raises the share of the block that hold repair may add as buffers, for a unit named in
# syn/config.mk with its reason.
rename repair_timing_helper repair_timing_helper_flow
proc repair_timing_helper { args } {
  repair_timing_helper_flow {*}$args -max_buffer_percent $::env(UDC_HOLD_BUFFER_PERCENT)
}
