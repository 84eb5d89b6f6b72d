# Timing repair limits

# Let the hold repair add buffers up to half the cell count.
# The resizer stops at 20 % of the instances by default. A small unit with many flop-to-flop and
# macro input paths (the egress, 4,812 cells after placement) needs more than that to reach the
# 0.3 ns repair target, and the flow then stops with RSZ-0060.
if { [llength [info commands ::mgo_repair_timing_stock]] == 0 } {
  rename ::repair_timing_helper ::mgo_repair_timing_stock
  proc ::repair_timing_helper { args } {
    ::mgo_repair_timing_stock -max_buffer_percent $::env(MGO_MAX_BUFFER_PERCENT) {*}$args
  }
}
