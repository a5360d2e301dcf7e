# Hold between the unit tops of a synthesized build, at BC with ideal clocks
# Run from the worktree as: TOP=cpg_top_l1 sta -exit syn/unit_hold.tcl

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach name {AO_RVT_FF_nldm_211120.lib.gz INVBUF_RVT_FF_nldm_220122.lib.gz \
    OA_RVT_FF_nldm_211120.lib.gz SIMPLE_RVT_FF_nldm_211120.lib.gz SEQ_RVT_FF_nldm_220123.lib} {
  read_liberty $lib_dir/asap7sc7p5t_$name
}
foreach file [glob $lib_dir/fake*.lib] {
  read_liberty $file
}
read_verilog build/syn/top/$::env(TOP)/netlist.v
link_design $::env(TOP)
read_sdc syn/cpg.sdc

# Registers and macros by unit
array set unit_cells {}
foreach cell [all_registers -cells] {
  if {[regexp {^u_core\.(u_[a-z]+)\.} [get_full_name $cell] -> unit]} {
    lappend unit_cells($unit) $cell
  } else {
    lappend unit_cells(top) $cell
  }
}

# Worst hold path from each unit into all the others
foreach unit [lsort [array names unit_cells]] {
  set others {}
  foreach other [array names unit_cells] {
    if {$other ne $unit} {
      lappend others {*}$unit_cells($other)
    }
  }
  set worst ""
  set count 0
  foreach end [find_timing_paths -path_delay min -from $unit_cells($unit) -to $others \
      -group_path_count 100000 -endpoint_path_count 1] {
    incr count
    set slack [get_property $end slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
      set path "[get_full_name [get_property $end startpoint]] -> [get_full_name [get_property $end endpoint]]"
    }
  }
  if {$count == 0} {
    puts "from $unit ends 0"
  } else {
    puts [format "from %s ends %d worst_hold %.1f %s" $unit $count $worst $path]
  }
}
