# The fake macros have 24 nm pins at their edge. The router reaches them
# without shorts only where a track of the layer above runs
# MACRO_PIN_TRACK_OFFSET inside the pin centre, so every macro is moved by
# less than half a pitch after placement.
proc snap_offset {position origin step} {
  set rest [expr {fmod($position - $origin, $step)}]
  if {$rest < 0} {
    set rest [expr {$rest + $step}]
  }
  if {$rest > $step / 2} {
    return [expr {$step - $rest}]
  }
  return [expr {-$rest}]
}

proc snap_macros_to_tracks {} {
  set block [ord::get_db_block]
  set tech [ord::get_db_tech]
  foreach inst [$block getInsts] {
    if {![[$inst getMaster] isBlock]} {
      continue
    }

    # first signal pin of the macro
    set pin_box ""
    foreach iterm [$inst getITerms] {
      if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
        continue
      }
      foreach mpin [[$iterm getMTerm] getMPins] {
        foreach geometry [$mpin getGeometry] {
          set layer [$geometry getTechLayer]
          if {$layer ne "NULL"} {
            set pin_box [$iterm getBBox]
            break
          }
        }
        break
      }
      if {$pin_box ne ""} {
        break
      }
    }
    if {$pin_box eq ""} {
      continue
    }

    # pin layer tracks for y, the layer above for x
    set above [$tech findRoutingLayer [expr {[$layer getRoutingLevel] + 1}]]
    set x_grid [$block findTrackGrid $above]
    set y_grid [$block findTrackGrid $layer]
    lassign [$x_grid getGridPatternX 0] x_origin x_count x_step
    lassign [$y_grid getGridPatternY 0] y_origin y_count y_step
    set x_center [expr {([$pin_box xMin] + [$pin_box xMax]) / 2.0}]
    set y_center [expr {([$pin_box yMin] + [$pin_box yMax]) / 2.0}]
    set box [$inst getBBox]
    set inward [expr {$x_center < ([$box xMin] + [$box xMax]) / 2.0 ? 1 : -1}]
    set track_inside [expr {$inward * [ord::microns_to_dbu $::env(MACRO_PIN_TRACK_OFFSET)]}]
    set dx [expr {round([snap_offset [expr {$x_center + $track_inside}] $x_origin $x_step])}]
    set dy [expr {round([snap_offset $y_center $y_origin $y_step])}]
    if {$dx == 0 && $dy == 0} {
      continue
    }

    lassign [$inst getLocation] x y
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$x + $dx}] [expr {$y + $dy}]
    $inst setPlacementStatus $status
    puts "macro [$inst getName] moved by [ord::dbu_to_microns $dx] [ord::dbu_to_microns $dy] um onto the tracks"
  }
}

snap_macros_to_tracks
