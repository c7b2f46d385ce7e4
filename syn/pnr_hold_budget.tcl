# Raises the share of the block that hold repair may add as buffers (see syn/config.mk).
rename repair_timing_helper repair_timing_helper_flow
proc repair_timing_helper { args } {
  repair_timing_helper_flow {*}$args -max_buffer_percent $::env(UDC_HOLD_BUFFER_PERCENT)
}
