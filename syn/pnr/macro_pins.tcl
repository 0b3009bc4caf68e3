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

# The fakeregfile macros leave their pin layer free between the edge pins
# and the supply rails behind them. A via dropped onto such a pin needs a
# patch of pin-layer metal for its minimum area, which the router puts on the
# rail side, so the cut layer above the pins is blocked over each pin edge.
# Every pin is then left on its own layer, straight out of the macro.
proc block_pin_vias {pattern} {
  set block [ord::get_db_block]
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {![$master isBlock] || ![regexp "^($pattern)\$" [$master getName]]} {
      continue
    }

    # signal pins by the edge they sit on
    set box [$inst getBBox]
    set edges [dict create]
    foreach iterm [$inst getITerms] {
      if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
        continue
      }
      set layer ""
      foreach mpin [[$iterm getMTerm] getMPins] {
        foreach geometry [$mpin getGeometry] {
          set layer [$geometry getTechLayer]
          break
        }
        break
      }
      if {$layer eq "" || $layer eq "NULL"} {
        continue
      }
      set pin [$iterm getBBox]
      set side [pin_edge $pin $box]
      set cut [$layer getUpperLayer]
      set key "$side [$cut getName]"
      lassign [list [$pin xMin] [$pin yMin] [$pin xMax] [$pin yMax]] x1 y1 x2 y2
      if {[dict exists $edges $key]} {
        lassign [dict get $edges $key] cut_layer a1 b1 a2 b2 width
        lassign [list [expr {min($a1, $x1)}] [expr {min($b1, $y1)}] \
          [expr {max($a2, $x2)}] [expr {max($b2, $y2)}]] x1 y1 x2 y2
      }
      if {$side eq "left" || $side eq "right"} {
        set width [expr {[$pin xMax] - [$pin xMin]}]
      } else {
        set width [expr {[$pin yMax] - [$pin yMin]}]
      }
      dict set edges $key [list $cut $x1 $y1 $x2 $y2 $width]
    }

    # one blockage an edge, a pin width wider on each side, so that no via
    # whose landing touches a pin fits
    dict for {key value} $edges {
      lassign $value cut x1 y1 x2 y2 width
      if {[lindex $key 0] eq "left" || [lindex $key 0] eq "right"} {
        set x1 [expr {$x1 - $width}]
        set x2 [expr {$x2 + $width}]
      } else {
        set y1 [expr {$y1 - $width}]
        set y2 [expr {$y2 + $width}]
      }
      odb::dbObstruction_create $block $cut $x1 $y1 $x2 $y2
      puts "macro [$inst getName]: [$cut getName] blocked over its [lindex $key 0] pins"
    }
  }
}

proc pin_edge {pin box} {
  set distances [list \
    left [expr {[$pin xMin] - [$box xMin]}] \
    right [expr {[$box xMax] - [$pin xMax]}] \
    bottom [expr {[$pin yMin] - [$box yMin]}] \
    top [expr {[$box yMax] - [$pin yMax]}]]
  set side left
  set nearest ""
  foreach {name distance} $distances {
    if {$nearest eq "" || $distance < $nearest} {
      set side $name
      set nearest $distance
    }
  }
  return $side
}
