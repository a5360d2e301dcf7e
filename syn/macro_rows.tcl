# Macros of a crowded unit placed by hand in rows
# The automatic placer packed the tall RAM macros of the acquisition units
# side by side, each pin edge 4 um from the back of its neighbour, and the
# router could not bring the pins out. Here the macros of CPG_ROW_MASTER stand
# in a row along the bottom and the top edge of the core, in pairs back to
# back, so that every pin edge faces a channel of CPG_ROW_CHANNEL um that opens
# toward the middle of the core. The other macros stand in one row across the
# middle, each with a channel on its pin side. Every macro is fixed before the
# automatic placer runs, so it has nothing left to place.

proc cpg_place_macro {inst x y orient} {
  set dbu [[ord::get_db_block] getDbUnitsPerMicron]
  $inst setOrient $orient
  $inst setLocation [expr {round($x * $dbu)}] [expr {round($y * $dbu)}]
  $inst setPlacementStatus FIRM
}

proc cpg_macro_rows {} {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set core [$block getCoreArea]
  set x_min [expr {[$core xMin] / double($dbu)}]
  set y_min [expr {[$core yMin] / double($dbu)}]
  set x_max [expr {[$core xMax] / double($dbu)}]
  set y_max [expr {[$core yMax] / double($dbu)}]
  set channel $::env(CPG_ROW_CHANNEL)
  set gap 0.2

  set tall {}
  set others {}
  foreach inst [$block getInsts] {
    if {![[$inst getMaster] isBlock]} {
      continue
    }
    if {[[$inst getMaster] getName] eq $::env(CPG_ROW_MASTER)} {
      lappend tall [list [$inst getName] $inst]
    } else {
      lappend others [list [$inst getName] $inst]
    }
  }
  set tall [lsort -dictionary -index 0 $tall]
  set others [lsort -dictionary -index 0 $others]

  # Edge rows, the first half at the bottom unless CPG_ROW_BOTTOM gives the count
  set bottom [expr {([llength $tall] + 1) / 2}]
  if {[info exists ::env(CPG_ROW_BOTTOM)]} {
    set bottom $::env(CPG_ROW_BOTTOM)
  }
  set index 0
  foreach entry $tall {
    set inst [lindex $entry 1]
    set width [expr {[[$inst getMaster] getWidth] / double($dbu)}]
    set height [expr {[[$inst getMaster] getHeight] / double($dbu)}]
    set slot [expr {$index < $bottom ? $index : $index - $bottom}]
    set pair [expr {$slot / 2}]
    set x [expr {$x_min + $channel + $pair * (2 * $width + $gap + $channel)}]
    if {$slot % 2} {
      set x [expr {$x + $width + $gap}]
      set orient [expr {$index < $bottom ? "MY" : "R180"}]
    } else {
      set orient [expr {$index < $bottom ? "R0" : "MX"}]
    }
    if {$x + $width > $x_max} {
      error "cpg_macro_rows: [$inst getName] does not fit into the row"
    }
    set y [expr {$index < $bottom ? $y_min : $y_max - $height}]
    cpg_place_macro $inst $x $y $orient
    incr index
  }

  # Middle row, pins on the left of each macro
  set x [expr {$x_min + $channel}]
  foreach entry $others {
    set inst [lindex $entry 1]
    set width [expr {[[$inst getMaster] getWidth] / double($dbu)}]
    set height [expr {[[$inst getMaster] getHeight] / double($dbu)}]
    if {$x + $width > $x_max} {
      error "cpg_macro_rows: [$inst getName] does not fit into the middle row"
    }
    cpg_place_macro $inst $x [expr {($y_min + $y_max - $height) / 2.0}] R0
    set x [expr {$x + $width + $channel}]
  }
  puts "cpg_macro_rows: [llength $tall] macros in the edge rows, [llength $others] in the middle"
}

cpg_macro_rows
