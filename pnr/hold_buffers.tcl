# Hook ahead of the timing repair behind the clock tree and after the global
# route, which lets hold repair add buffers up to HOLD_BUFFER_PERCENT of the
# design's instances.
#
# The stock flow has no variable for repair_timing's -max_buffer_percent, and
# its default of 20 stopped hold repair on the result merge with outputs still
# missing hold at the fast corner. The flow's repair helper is wrapped so that
# both repairs pass the raised cap, which setup repair ignores.
if {[info procs ::stock_repair_timing_helper] eq ""} {
  rename ::repair_timing_helper ::stock_repair_timing_helper
  proc ::repair_timing_helper {args} {
    ::stock_repair_timing_helper {*}$args -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)
  }
}
