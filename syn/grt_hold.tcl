# Timing repair of the global route stage at each corner's port clock latency
# One SDC latency cannot follow the clock tree's speed at two corners, so we
# measure the tree again on the global route parasitics, let the stock repair
# run at the flow corner, and follow it with a hold-only pass at each other
# corner. The flow corner's latency is set again at the end.
#
# Both passes keep HOLD_SLACK_MARGIN (ps) of hold slack. With no margin the
# routed wires took back the last few ps at BC (-2.4 ps on cpg_corr, -3.1 ps on
# cpg_meas), because the repair sees only the global route parasitics.

source [file join [file dirname [info script]] io_latency.tcl]

rename repair_timing_helper cpg_stock_repair_timing_helper

proc repair_timing_helper {args} {
  set margin 0
  if {[info exists ::env(HOLD_SLACK_MARGIN)] && $::env(HOLD_SLACK_MARGIN) ne ""} {
    set margin $::env(HOLD_SLACK_MARGIN)
  }
  puts "port clock latency at $::env(CORNER): [cpg_io_latency $::env(CORNER)]"
  cpg_stock_repair_timing_helper {*}$args
  foreach corner $::env(CORNERS) {
    if {$corner eq $::env(CORNER)} {
      continue
    }
    puts "port clock latency at $corner: [cpg_io_latency $corner]"
    log_cmd repair_timing -hold -hold_margin $margin -verbose
  }
  puts "port clock latency at $::env(CORNER): [cpg_io_latency $::env(CORNER)]"
}
