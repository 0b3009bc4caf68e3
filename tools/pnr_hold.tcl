# Hold at the fast corner with the full clock uncertainty needs a buffer on
# most short paths, more than the default cap of one fifth of the cells, so
# repairs here take the cap from HOLD_BUFFER_PERCENT.
if {[info commands repair_timing_capped] eq ""} {
  rename repair_timing repair_timing_capped
  proc repair_timing {args} {
    if {[lsearch -exact $args -max_buffer_percent] < 0} {
      lappend args -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)
    }
    uplevel 1 [list repair_timing_capped {*}$args]
  }
}
