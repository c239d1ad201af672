# Hold repair limit

# Let the repair add hold buffers up to half the instance count rather than the resizer's 20%.
# Inputs may change 18 ps before the clock, so every register loaded from an input needs about
# 60 ps of hold delay, and a unit with many registered inputs (the control unit's error log)
# reached the default limit with hold still failing.
rename repair_timing_helper flow_repair_timing_helper
proc repair_timing_helper { args } {
  flow_repair_timing_helper {*}$args -max_buffer_percent 50
}
