# Raises the resizer's buffer limit in the repair calls of CTS and global
# routing to HOLD_BUFFER_PERCENT of the instance count.
rename repair_timing_helper repair_timing_helper_stock
proc repair_timing_helper {args} {
  repair_timing_helper_stock {*}$args -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)
}
