# Latency of the virtual port clocks, from the unit's own clock tree
# The constraints time the ports against clk_io and fe_clk_io in layout. A
# port path starts or ends at a register of a neighbouring unit on the same
# tree, so we give each virtual clock one latency, the median at the clock
# pins of its real clock's flops. The tree's early and late ends sit at the
# macros' clock pins, and taking them as the port clock's range left hold at
# the ports pessimistic by the whole skew (515 to 867 ps on cpg_acq).

proc cpg_io_latency_range {real corner} {
  set file [file join $::env(REPORTS_DIR) latency_${real}_$corner.txt]
  report_clock_latency -clock $real -corner $corner > $file
  set channel [open $file r]
  set text [read $channel]
  close $channel
  if {![regexp -line {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency$} $text -> early late]} {
    error "cpg_io_latency: no latency of $real at $corner in $file"
  }
  return [list $early $late]
}

# Arrival properties take the latest of every corner for max and the earliest
# for min, so the flow corner (WC) reads max and every other corner reads min.
proc cpg_flop_median {real corner} {
  set property [expr {$corner eq $::env(CORNER) ? "arrival_max_rise" : "arrival_min_rise"}]
  set arrivals {}
  foreach pin [all_registers -clock $real -clock_pins -edge_triggered] {
    set arrival [get_property $pin $property]
    if {[string is double -strict $arrival]} {
      lappend arrivals $arrival
    }
  }
  if {[llength $arrivals] == 0} {
    return {}
  }
  set arrivals [lsort -real $arrivals]
  return [lindex $arrivals [expr {[llength $arrivals] / 2}]]
}

proc cpg_io_latency {corner} {
  set figures {}
  foreach {real virtual} {clk clk_io fe_clk fe_clk_io} {
    if {[llength [get_clocks -quiet $real]] == 0 || [llength [get_clocks -quiet $virtual]] == 0} {
      continue
    }
    lassign [cpg_io_latency_range $real $corner] early late

    # Midpoint of the range where the flops give no arrival inside it
    set latency [cpg_flop_median $real $corner]
    if {$latency eq "" || $latency < $early || $latency > $late} {
      set latency [expr {($early + $late) / 2.0}]
    }

    set_clock_latency -min $latency [get_clocks $virtual]
    set_clock_latency -max $latency [get_clocks $virtual]
    lappend figures $virtual $early $late [format %.2f $latency]
  }
  return $figures
}

if {[info exists ::env(CPG_IO_LATENCY_NOW)]} {
  puts "port clock latency at $::env(CORNER): [cpg_io_latency $::env(CORNER)]"
}
