# Macro pins clear of the via tracks above them
# The RAM macros have their pins on M4 at one edge, and their own M4 supply
# straps start 48 nm inside that edge. Where a track of the layer above passes
# over the pin or just inside it, the router lands a via there, and the M4 of
# that via reaches the strap ends (350 violations at one macro of cpg_meas, 42
# at the mirrored macros of cpg_pred). We move each macro by less than half a
# track pitch, so that a track passes 13 nm outside its pin edge. The via on
# that track covers the outer half of the pin and stays 38 nm from the straps,
# which is where the two macros of cpg_bus happened to sit, and they routed
# clean.
#
# The router may still take a track just inside the edge for a via when the
# one outside is busy, and that via's M4 again meets the straps (3 violations
# at one macro of cpg_pred). A blockage of the upper layer 30 nm to 200 nm
# inside the pin edge keeps those tracks free.

proc cpg_macro_snap {} {
  set block [ord::get_db_block]
  set moved 0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {![$master isBlock]} {
      continue
    }

    # Pin layer and pin edge from the first signal pin
    set pin_layer ""
    set pin_x 0
    foreach iterm [$inst getITerms] {
      set mterm [$iterm getMTerm]
      if {[$mterm getSigType] ne "SIGNAL"} {
        continue
      }
      foreach mpin [$mterm getMPins] {
        foreach box [$mpin getGeometry] {
          set pin_layer [$box getTechLayer]
          break
        }
        break
      }
      if {$pin_layer ne ""} {
        set pin_box [$iterm getBBox]
        set pin_x [expr {([$pin_box xMin] + [$pin_box xMax]) / 2}]
        set pin_y [expr {([$pin_box yMin] + [$pin_box yMax]) / 2}]
        break
      }
    }
    if {$pin_layer eq ""} {
      continue
    }

    set bbox [$inst getBBox]
    set outside [expr {round(0.013 * [$block getDbUnitsPerMicron])}]
    if {abs($pin_x - [$bbox xMin]) < abs($pin_x - [$bbox xMax])} {
      set edge [$bbox xMin]
      set outside [expr {-$outside}]
    } else {
      set edge [$bbox xMax]
    }

    # Vertical tracks of the routing layer above the pins
    set via_layer [$pin_layer getUpperLayer]
    set track_layer [$via_layer getUpperLayer]
    set grid [$block findTrackGrid $track_layer]
    if {$grid eq "NULL" || [$grid getNumGridPatternsX] == 0} {
      continue
    }
    lassign [$grid getGridPatternX 0] origin count step
    set offset [expr {($edge + $outside - $origin) % $step}]
    set shift [expr {$offset <= $step / 2 ? -$offset : $step - $offset}]

    # Pins on the tracks of their own layer, or the router finds no access
    # point. Macros placed by hand in the top row of cpg_acqpost sat off
    # these tracks, and 4,793 pins had none.
    set rise 0
    set pin_grid [$block findTrackGrid $pin_layer]
    if {$pin_grid ne "NULL" && [$pin_grid getNumGridPatternsY] > 0} {
      lassign [$pin_grid getGridPatternY 0] origin count step
      set offset [expr {($pin_y - $origin) % $step}]
      set rise [expr {$offset <= $step / 2 ? -$offset : $step - $offset}]
      set core [$block getCoreArea]
      if {[$bbox yMin] + $rise < [$core yMin] || [$bbox yMax] + $rise > [$core yMax]} {
        set rise [expr {$rise < 0 ? $rise + $step : $rise - $step}]
      }
    }

    if {$shift != 0 || $rise != 0} {
      set status [$inst getPlacementStatus]
      $inst setPlacementStatus PLACED
      lassign [$inst getLocation] x y
      $inst setLocation [expr {$x + $shift}] [expr {$y + $rise}]
      $inst setPlacementStatus $status
      incr moved
    }

    # Strip of the via layer's tracks just inside the pin edge kept free
    set inward [expr {$outside < 0 ? 1 : -1}]
    set strip_near [expr {$edge + $shift + $inward * round(0.030 * [$block getDbUnitsPerMicron])}]
    set strip_far [expr {$edge + $shift + $inward * round(0.200 * [$block getDbUnitsPerMicron])}]
    set box [$inst getBBox]
    odb::dbObstruction_create $block $track_layer [expr {min($strip_near, $strip_far)}] [$box yMin] \
      [expr {max($strip_near, $strip_far)}] [$box yMax]
    puts "macro_snap [$inst getName] edge $edge shift $shift rise $rise"
  }
  puts "macro_snap: $moved macros moved"
}

cpg_macro_snap
