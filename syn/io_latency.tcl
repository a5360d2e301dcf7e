# Latency of the virtual port clocks, from the unit's own clock tree
# The constraints time the ports against clk_io and fe_clk_io in layout. We
# give each the earliest and latest latency at the registers of its real
# clock at one corner, so a port path sees a neighbouring register on a tree
# like the unit's own.

proc cpg_io_latency {corner} {
  set figures {}
  foreach {real virtual} {clk clk_io fe_clk fe_clk_io} {
    if {[llength [get_clocks -quiet $real]] == 0 || [llength [get_clocks -quiet $virtual]] == 0} {
      continue
    }
    set file [file join $::env(REPORTS_DIR) latency_${real}_$corner.txt]
    report_clock_latency -clock $real -corner $corner > $file
    set channel [open $file r]
    set text [read $channel]
    close $channel
    if {![regexp -line {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency$} $text -> early late]} {
      error "cpg_io_latency: no latency of $real at $corner in $file"
    }
    set_clock_latency -min $early [get_clocks $virtual]
    set_clock_latency -max $late [get_clocks $virtual]
    lappend figures $virtual $early $late
  }
  return $figures
}

if {[info exists ::env(CPG_IO_LATENCY_NOW)]} {
  puts "port clock latency at $::env(CORNER): [cpg_io_latency $::env(CORNER)]"
}
