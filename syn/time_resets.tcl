# ============================================================================
# time_resets.tcl : time reset pins from the clock tree on
# ============================================================================
# The SDC cuts every path to asynchronous set and reset pins, because before
# placement their nets are unbuffered. Placement has buffered them by now, so
# the cut is taken back and recovery and removal are timed and repaired.
unset_path_exceptions -to [all_registers -async_pins]

# The broad cut absorbed the SDC's exception for the reset synchronizers
# (instances named u_rst_*), so it is set again here. Their flops take the
# reset asynchronously and release it through their own two stages.
set synchronizer_resets {}
foreach pin [all_registers -async_pins] {
  if {[string match *u_rst_* [get_full_name $pin]]} {
    lappend synchronizer_resets $pin
  }
}
if {[llength $synchronizer_resets] > 0} {
  set_false_path -to $synchronizer_resets
}
