# Synthesis of one top at the slow corner, run as: gatesyn tools/synth.tcl name=value ..

# Arguments
array set arg {
  top        ""
  out        ""
  rtl        ""
  list       ""
  sdc        ""
  libs       ""
  lefs       ""
  dont_use   ""
  params     ""
  threads    2
  effort     medium
  macro_bits 4096
  macro_libs ""
  macro_list ""
  stages     ""
  paths      5
  endpoints  50
}
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> name value] || ![info exists arg($name)]} {
    puts stderr "synth.tcl: unknown argument '$word'"
    exit 2
  }
  set arg($name) $value
}
foreach name {top out rtl sdc libs} {
  if {$arg($name) eq ""} {
    puts stderr "synth.tcl: $name= is required"
    exit 2
  }
}
file mkdir $arg(out)
set summary [file join $arg(out) summary.tsv]

proc write_summary {fields} {
  set channel [open $::summary w]
  puts $channel [join $fields "\t"]
  close $channel
}

proc give_up {status message} {
  regsub -all {\s+} $message " " message
  write_summary [list $::arg(top) $status - - - - - - - - $message]
  puts stderr "synth.tcl: $::arg(top): $status: $message"
  exit 1
}

# Sources from a file list, paths relative to the list
proc read_file_list {path} {
  set folder [file dirname $path]
  set files {}
  set includes {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$|#.*$} $line "" line
    foreach word $line {
      if {[regexp {^\+incdir\+(.*)$} $word -> dirs]} {
        foreach dir [split [string trimright $dirs +] +] {
          lappend includes [file normalize [file join $folder $dir]]
        }
      } elseif {[string index $word 0] in {- +}} {
        close $channel
        give_up "read failed" "$path: option $word is not understood here"
      } else {
        lappend files [file normalize [file join $folder $word]]
      }
    }
  }
  close $channel
  return [list $files $includes]
}

# Libraries
set_thread_count $arg(threads)
read_liberty -dont_use $arg(dont_use) $arg(libs)
if {$arg(macro_libs) ne ""} {
  read_liberty $arg(macro_libs)
}
if {$arg(lefs) ne ""} {
  read_lef $arg(lefs)
}

# Sources
set rtl [file normalize $arg(rtl)]
set includes [list $rtl]
if {$arg(list) ne ""} {
  lassign [read_file_list $arg(list)] files list_includes
  set includes [concat $list_includes $includes]
} else {
  set files [list [file join $rtl $arg(top).v]]
}

# RAM tiles on the platform macros
# The wrappers tile every array above macro_bits from the macros when
# CPG_RAM_MACROS is defined. Their tiling modules come from their own list,
# which the build lists leave out.
if {$arg(macro_list) ne ""} {
  lassign [read_file_list $arg(macro_list)] macro_files -
  set files [concat $files $macro_files]
}

set options [list -top $arg(top) -ignore_assertions -define CPG_RAM_MACROS]
foreach dir [lsort -unique $includes] {
  lappend options -include $dir
}
foreach pair $arg(params) {
  lappend options -parameter $pair
}
if {$arg(list) eq ""} {
  lappend options -library_dir $rtl
}
set_memory_limit $arg(macro_bits)
set_design_rules -same_polarity

if {[catch {read_rtl {*}$options {*}$files; link_design} message]} {
  give_up "read failed" $message
}

# Constraints
if {[catch {read_sdc $arg(sdc)} message]} {
  give_up "constraints failed" $message
}

# Inner stages guide the equivalence checker and leave the netlist as it is
set stage_options {}
if {$arg(stages) ne ""} {
  set stage_options [list -stages $arg(stages)]
}
if {[catch {synthesize -effort $arg(effort) {*}$stage_options} message]} {
  give_up "synthesis failed" $message
}

# Reports
set reports $arg(out)
report_results > [file join $reports results.txt]
report_cell_usage > [file join $reports cells.txt]
report_estimate -path_count 4 > [file join $reports estimate.txt]
report_checks -path_count $arg(paths) > [file join $reports paths.txt]
report_checks -path_count $arg(endpoints) -format end > [file join $reports endpoints.txt]
set registers [all_registers -cells]
if {[llength $registers] > 0} {
  report_checks -from $registers -to $registers -path_count $arg(paths) \
    > [file join $reports paths_reg2reg.txt]
}
write_netlist [file join $reports netlist.v]

# Summary line
proc figure {path pattern} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  if {[regexp -line $pattern $text -> value]} {
    return $value
  }
  return -
}

set results [file join $reports results.txt]
set cells [figure $results {^cells\s+(\S+)}]
set flops [figure $results {^registers\s+(\S+)}]
set area [figure $results {^area\s+(\S+)}]
set ideal_wns [figure $results {^worst slack\s+(\S+)}]
set ideal_tns [figure $results {^total negative slack\s+(\S+)}]

# Worst paths, one line each
set channel [open [file join $reports paths.txt] r]
set text [read $channel]
close $channel
set worst {}
foreach {- end slack start} [regexp -all -inline -line \
    {^Endpoint ([^,\s]+), slack (\S+)\nStartpoint ([^,\s]+)} $text] {
  lappend worst [list $slack $start $end]
}
set channel [open [file join $reports worst_paths.txt] w]
puts $channel "slack_ideal_ps\tstart\tend"
foreach path $worst {
  puts $channel [join $path "\t"]
}
close $channel
lassign [lindex $worst 0] - worst_start worst_end
if {[llength $worst] == 0} {
  set worst_start -
  set worst_end -
}

set macros 0
set channel [open [file join $reports macros.txt] w]
foreach cell [get_cells *] {
  set box [get_property $cell ref_name]
  if {[string match fakeram* $box] || [string match fakeregfile* $box]} {
    puts $channel "[get_full_name $cell] $box"
    incr macros
  }
}
close $channel

# The slack of the layout estimate is only in the log, where the make rule finds it
write_summary [list $arg(top) ok $cells $flops $area $macros - $ideal_wns $ideal_tns \
  $worst_start $worst_end]
