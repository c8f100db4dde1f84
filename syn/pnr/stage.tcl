# Read by the flow before each stage loads the design

# Recovery and removal of the asynchronous resets, in repair and in reports
set ::sta_recovery_removal_checks_enabled 1

# Hold repair may add buffers up to HOLD_BUFFER_PERCENT of the cells instead
# of the stock 20%, because a unit laid out alone needs them on most input
# ports and on its reset net, all of which meet flops behind a gated clock
if {[info commands al_repair_timing_stock] eq ""} {
  rename repair_timing al_repair_timing_stock
  proc repair_timing {args} {
    if {[lsearch -exact $args -recover_power] < 0} {
      lappend args -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)
    }
    uplevel 1 [list al_repair_timing_stock {*}$args]
  }
}
