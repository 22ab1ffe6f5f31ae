# =============================================================================
# macro_tracks.tcl : moves placed macros so their pins lie on tracks
# =============================================================================

# The register-file macro has its pins on M4 every 0.096 um, two M4 tracks,
# and the macro placer puts macros on the manufacturing grid only. A pin off
# its track can be reached only by an off-track wire, which breaks spacing to
# the wires on the tracks beside it. Each macro is therefore moved so that
# the centre of its first signal pin lies on a track of the pin layer (across
# it) and of the layer above (along it).
#
# The move also keeps the pin edge at least 0.15 um from the border of the
# global router's gcells, which are 0.57 um squares from the die origin. Where
# the edge lay 24 nm to 30 nm past a border, the gcell of the pins was nearly
# all macro, the router gave their nets no way in on the pin layer, and every
# pin of that macro was reached by a via from above through the blocked strip
# of macro_pin_blockage.tcl.

set block [ord::get_db_block]
set tech  [ord::get_db_tech]
set core  [$block getCoreArea]
set dbu   [$block getDbUnitsPerMicron]
set gcell  [expr { round(0.57 * $dbu) }]
set margin [expr { round(0.15 * $dbu) }]

# Origin and pitch of the first track pattern of a layer
proc track_step {block layer axis} {
  set grid [$block findTrackGrid $layer]
  if { $grid == "NULL" } {
    error "macro_tracks: no tracks on [$layer getName]"
  }
  if { $axis == "y" } {
    set lines [$grid getGridY]
  } else {
    set lines [$grid getGridX]
  }
  if { [llength $lines] < 2 } {
    error "macro_tracks: fewer than two $axis tracks on [$layer getName]"
  }
  return [list [lindex $lines 0] [expr { [lindex $lines 1] - [lindex $lines 0] }]]
}

# Shift that puts a coordinate on a track, between the least and most shift
# that keep the macro inside the core
proc track_shift {coord origin pitch least most} {
  set shift [expr { $origin + round(double($coord - $origin) / $pitch) * $pitch - $coord }]
  foreach candidate [list $shift [expr { $shift - $pitch }] [expr { $shift + $pitch }]] {
    if { $candidate >= $least && $candidate <= $most } {
      return $candidate
    }
  }
  error "macro_tracks: no track within the core"
}

# Distance from a pin edge to the gcell border on the macro side of it; side
# is -1 where the macro lies above or right of the edge, 1 where below or left
proc gcell_room {edge side gcell} {
  set offset [expr { $edge % $gcell }]
  if { $side < 0 } {
    return $offset
  }
  return [expr { ($gcell - $offset) % $gcell }]
}

# Track shift nearest to the first that also keeps the pin edge clear of a
# gcell border
proc gcell_shift {shift pitch edge side least most gcell margin} {
  for {set step 0} {$step <= 16} {incr step} {
    foreach candidate [list [expr { $shift + $step * $pitch }] [expr { $shift - $step * $pitch }]] {
      if { $candidate < $least || $candidate > $most } {
        continue
      }
      if { [gcell_room [expr { $edge + $candidate }] $side $gcell] >= $margin } {
        return $candidate
      }
    }
  }
  error "macro_tracks: no track shift clear of the gcell borders"
}

set moved 0
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }

  # First signal pin and the layer it is drawn on
  set pin_box ""
  foreach iterm [$inst getITerms] {
    if { [[$iterm getMTerm] getSigType] != "SIGNAL" } {
      continue
    }
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach shape [$mpin getGeometry] {
        set pin_layer [$shape getTechLayer]
        break
      }
      break
    }
    set pin_box [$iterm getBBox]
    break
  }
  if { $pin_box == "" } {
    continue
  }
  set above [$tech findRoutingLayer [expr { [$pin_layer getRoutingLevel] + 1 }]]

  set center_x [expr { ([$pin_box xMin] + [$pin_box xMax]) / 2 }]
  set center_y [expr { ([$pin_box yMin] + [$pin_box yMax]) / 2 }]
  set box [$inst getBBox]

  # Across the pin layer's direction on its own tracks, along it on the
  # tracks of the layer above
  if { [$pin_layer getDirection] == "HORIZONTAL" } {
    lassign [track_step $block $pin_layer y] origin_y pitch_y
    lassign [track_step $block $above x] origin_x pitch_x
  } else {
    lassign [track_step $block $pin_layer x] origin_x pitch_x
    lassign [track_step $block $above y] origin_y pitch_y
  }
  set least_x [expr { [$core xMin] - [$box xMin] }]
  set most_x  [expr { [$core xMax] - [$box xMax] }]
  set least_y [expr { [$core yMin] - [$box yMin] }]
  set most_y  [expr { [$core yMax] - [$box yMax] }]
  set shift_x [track_shift $center_x $origin_x $pitch_x $least_x $most_x]
  set shift_y [track_shift $center_y $origin_y $pitch_y $least_y $most_y]

  # Pin edge clear of the gcell borders
  if { [$pin_box xMin] == [$box xMin] } {
    set shift_x [gcell_shift $shift_x $pitch_x [$box xMin] -1 $least_x $most_x $gcell $margin]
  } elseif { [$pin_box xMax] == [$box xMax] } {
    set shift_x [gcell_shift $shift_x $pitch_x [$box xMax] 1 $least_x $most_x $gcell $margin]
  } elseif { [$pin_box yMin] == [$box yMin] } {
    set shift_y [gcell_shift $shift_y $pitch_y [$box yMin] -1 $least_y $most_y $gcell $margin]
  } elseif { [$pin_box yMax] == [$box yMax] } {
    set shift_y [gcell_shift $shift_y $pitch_y [$box yMax] 1 $least_y $most_y $gcell $margin]
  }

  if { $shift_x != 0 || $shift_y != 0 } {
    set status [$inst getPlacementStatus]
    lassign [$inst getLocation] x y
    $inst setPlacementStatus PLACED
    $inst setLocation [expr { $x + $shift_x }] [expr { $y + $shift_y }]
    $inst setPlacementStatus $status
    incr moved
  }
}
puts "macro_tracks: $moved macros moved onto the tracks of their pins"
