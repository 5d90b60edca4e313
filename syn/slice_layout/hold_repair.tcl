# Hold repair buffer limit

# Let repair_timing insert more buffers than its default of 20 percent of
# the instances. A unit placed alone has hundreds of inputs that reach a
# flop directly, and each of them needs a chain of delay buffers to cover
# the clock insertion delay, so the default limit stops hold repair long
# before the last port is repaired.
if { ![llength [info commands shn_repair_timing_stock]] } {
  rename repair_timing_helper shn_repair_timing_stock
  proc repair_timing_helper { args } {
    shn_repair_timing_stock {*}$args -max_buffer_percent $::env(SHN_HOLD_BUFFER_PERCENT)
  }
}
