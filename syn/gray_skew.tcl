# Spread of the Gray-coded pointers at their synchronizers
# The constraints bound each bit's data path by a maximum delay. This check
# also counts the clock arrivals: we time each bit from its Gray register to
# the first flop of its synchronizer and compare the spread of the bits of one
# pointer (data arrival less capture clock arrival) with the bound.

proc gray_skew_report {report bound} {
  set sources [get_cells -hierarchical *gray_reg*]
  set syncs [get_cells -hierarchical *_sync.chain_reg\[*]
  set ends {}
  if {[llength $sources] > 0 && [llength $syncs] > 0} {
    set ends [find_timing_paths -from $sources -to $syncs -unconstrained -path_delay max \
      -group_path_count 10000 -endpoint_path_count 1]
  }

  array set late {}
  array set early {}
  array set bits {}
  foreach end $ends {
    set start [get_full_name [get_property $end startpoint]]
    regsub {\[[0-9]+\].*$} $start "" pointer
    set clock_pin [get_property $end endpoint_clock_pin]
    set skew [expr {[get_property $end arrival] - [get_property $clock_pin arrival_max]}]
    if {![info exists bits($pointer)]} {
      set bits($pointer) 0
      set late($pointer) $skew
      set early($pointer) $skew
    }
    incr bits($pointer)
    set late($pointer) [expr {max($late($pointer), $skew)}]
    set early($pointer) [expr {min($early($pointer), $skew)}]
  }

  set channel [open $report a]
  set worst 0.0
  foreach pointer [lsort [array names bits]] {
    set spread [expr {$late($pointer) - $early($pointer)}]
    set worst [expr {max($worst, $spread)}]
    puts $channel [format "gray_skew %s bits %d spread %.1f bound %.1f %s" $pointer \
      $bits($pointer) $spread $bound [expr {$spread <= $bound ? "met" : "missed"}]]
  }
  puts $channel [format "gray_skew_pointers %d worst %.1f bound %.1f" [array size bits] $worst $bound]
  close $channel
}
