# Port delays moved onto the unit's own clock tree
# The constraints time the ports against the virtual clocks clk_io and
# fe_clk_io. A port path starts or ends at a register of a neighbouring unit
# on the same tree, so after clock tree synthesis we count each port delay
# from the clock's arrival at one flop of the unit, the one with the median
# latency at the flow corner. That arrival differs by corner, where a virtual
# clock latency is one figure for all corners. With the 496 ps of its WC tree
# as latency, the BC outputs of cpg_corr were held against a clock some 200 ps
# later than its BC tree, and hold repair at global route added 45,408
# buffers.
#
# The port delays are read back from the written constraints, moved from the
# virtual clock to the real one with the flop's clock pin as reference, and
# the virtual clock is deleted. The flow writes the result into the
# constraints of every later stage.

# Clock pin of the flop with the median latency at the flow corner
proc cpg_median_clock_pin {real} {
  set pins {}
  foreach pin [all_registers -clock $real -clock_pins -edge_triggered] {
    set arrival [get_property $pin arrival_max_rise]
    if {[string is double -strict $arrival]} {
      lappend pins [list $arrival [get_full_name $pin]]
    }
  }
  if {[llength $pins] == 0} {
    return {}
  }
  set pins [lsort -real -index 0 $pins]
  return [lindex $pins [expr {[llength $pins] / 2}] 1]
}

proc cpg_io_reference {} {
  set file [file join $::env(OBJECTS_DIR) port_delays.sdc]
  write_sdc $file
  set channel [open $file r]
  set lines [split [read $channel] "\n"]
  close $channel

  set moved {}
  foreach {real virtual} {clk clk_io fe_clk fe_clk_io} {
    if {[llength [get_clocks -quiet $real]] == 0 || [llength [get_clocks -quiet $virtual]] == 0} {
      continue
    }
    set pin [cpg_median_clock_pin $real]
    if {$pin eq ""} {
      error "cpg_io_reference: no flop of $real to take the port delays from"
    }

    set commands {}
    foreach line $lines {
      if {[regexp {^set_(input|output)_delay } $line] && \
          [string first "-clock \[get_clocks {$virtual}\]" $line] >= 0} {
        set clock_option "-clock \[get_clocks {$virtual}\]"
        set at [string first $clock_option $line]
        lappend commands [string replace $line $at [expr {$at + [string length $clock_option] - 1}] \
          "-clock \[get_clocks {$real}\] -reference_pin \[get_pins {$pin}\]"]
      }
    }
    if {[llength $commands] == 0} {
      error "cpg_io_reference: no port delay of $virtual in $file"
    }

    delete_clock [get_clocks $virtual]
    foreach command $commands {
      eval $command
    }

    # Bounds from input to output
    # A maximum delay counts the input delay from the reference pin's clock
    # arrival, which no capture clock takes back at the output, so each bound
    # between ports grows by that arrival at the flow corner.
    set arrival [get_property [get_pins $pin] arrival_max_rise]
    set command ""
    foreach line [expr {$real eq "clk" ? $lines : {}}] {
      append command $line "\n"
      if {![info complete $command]} {
        continue
      }
      if {[string match "set_max_delay*" $command] && [string first "get_clocks" $command] < 0 && \
          [regexp {^set_max_delay(.*\s)(-?[0-9.]+)\s*$} $command -> points bound]} {
        regsub -all {\\\n} $points " " points
        eval "set_max_delay -reset_path $points [expr {$bound + $arrival}]"
        lappend moved through [format %.1f $arrival]
      }
      set command ""
    }
    lappend moved $virtual $pin [llength $commands]
  }
  return $moved
}

# Arrival of the clock at each reference pin, for the reports
proc cpg_io_reference_arrivals {corner} {
  set property [expr {$corner eq $::env(CORNER) ? "arrival_max_rise" : "arrival_min_rise"}]
  set figures {}
  foreach real {clk fe_clk} {
    if {[llength [get_clocks -quiet $real]] == 0} {
      continue
    }
    set pin [cpg_median_clock_pin $real]
    if {$pin ne ""} {
      lappend figures $real [format %.2f [get_property [get_pins $pin] $property]]
    }
  }
  return $figures
}

if {[info exists ::env(CPG_IO_LATENCY_NOW)]} {
  puts "port delays moved to the tree: [cpg_io_reference]"
}
