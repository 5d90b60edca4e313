# Hold repair buffer limit

# Let repair_timing insert more buffers than its default of 20 percent of
# the instances. A unit placed alone has hundreds of inputs that reach a
# flop directly, and each one that reaches a flop clocked later than the
# port reference flop needs delay buffers to cover that skew, so the
# default limit can stop hold repair before the last port is repaired.
if { ![llength [info commands shn_repair_timing_stock]] } {
  rename repair_timing_helper shn_repair_timing_stock
  proc repair_timing_helper { args } {
    shn_repair_timing_stock {*}$args -max_buffer_percent $::env(SHN_HOLD_BUFFER_PERCENT)
  }
}
