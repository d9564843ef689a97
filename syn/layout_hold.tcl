# Hold repair in the clock tree and global route steps, with a higher limit on
# the buffers that it may add. The clock uncertainty counts at hold as well,
# so most short paths take a buffer and the default limit stops the repair
# with paths still failing.
rename repair_timing_helper repair_timing_helper_stock
proc repair_timing_helper {args} {
  repair_timing_helper_stock {*}$args -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)
}
