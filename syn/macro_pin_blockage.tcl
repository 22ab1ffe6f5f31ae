# =============================================================================
# macro_pin_blockage.tcl : routing blockage over the macro pin edges
# =============================================================================

# The register-file macro has 24 nm pins at one edge, and its own supply
# rails on the pin layer, 96 nm wide, begin 72 nm behind the pins, which is
# exactly the spacing that the platform asks next to wide metal. A via from
# the layer above, dropped on such a pin, has an enclosure on the pin layer
# that reaches 11 nm past the pin, inside that spacing. The stock flow blocks
# nothing there, and its router dropped such vias onto the pins. The layer
# above is therefore blocked over the pin strip, and the pins are reached on
# their own layer from outside the macro. The pin layer itself is blocked
# behind the pins, one spacing clear of them, so that no wire or patch runs
# towards the rails there.
#
# The block on the layer above also reaches 0.2 um out of the macro. A via
# on the next track out leaves 83 nm of pin-layer metal up to the pin end,
# just under the minimum area of M4, and the patch that the router then adds
# ran into the macro (seen on the clock nets, which start on M4).

set block [ord::get_db_block]
set tech  [ord::get_db_tech]
set dbu   [$block getDbUnitsPerMicron]

# Depth of the strip into the macro, up to the obstruction of the pin layer,
# and its reach out of it on the layer above
set depth [expr { round(0.1 * $dbu) }]
set reach [expr { round(0.2 * $dbu) }]

set blocked 0
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }

  # Extent of the signal pins and the layer they are drawn on
  set pin_layer ""
  set low_x ""
  foreach iterm [$inst getITerms] {
    if { [[$iterm getMTerm] getSigType] != "SIGNAL" } {
      continue
    }
    if { $pin_layer == "" } {
      foreach mpin [[$iterm getMTerm] getMPins] {
        foreach shape [$mpin getGeometry] {
          set pin_layer [$shape getTechLayer]
          break
        }
        break
      }
    }
    set box [$iterm getBBox]
    if { $low_x == "" } {
      lassign [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]] low_x low_y high_x high_y
    } else {
      set low_x  [expr { min($low_x, [$box xMin]) }]
      set low_y  [expr { min($low_y, [$box yMin]) }]
      set high_x [expr { max($high_x, [$box xMax]) }]
      set high_y [expr { max($high_y, [$box yMax]) }]
    }
  }
  if { $pin_layer == "" } {
    continue
  }
  set above [$tech findRoutingLayer [expr { [$pin_layer getRoutingLevel] + 1 }]]
  set space [$pin_layer getSpacing]
  set outline [$inst getBBox]

  # Grow the strip from the edge the pins sit on into the macro; on the pin
  # layer it begins one spacing behind the pins
  if { $low_x == [$outline xMin] } {
    set inner [list [expr { $high_x + $space }] $low_y [expr { [$outline xMin] + $depth }] $high_y]
    set low_x  [expr { [$outline xMin] - $reach }]
    set high_x [expr { [$outline xMin] + $depth }]
  } elseif { $high_x == [$outline xMax] } {
    set inner [list [expr { [$outline xMax] - $depth }] $low_y [expr { $low_x - $space }] $high_y]
    set low_x  [expr { [$outline xMax] - $depth }]
    set high_x [expr { [$outline xMax] + $reach }]
  } elseif { $low_y == [$outline yMin] } {
    set inner [list $low_x [expr { $high_y + $space }] $high_x [expr { [$outline yMin] + $depth }]]
    set low_y  [expr { [$outline yMin] - $reach }]
    set high_y [expr { [$outline yMin] + $depth }]
  } elseif { $high_y == [$outline yMax] } {
    set inner [list $low_x [expr { [$outline yMax] - $depth }] $high_x [expr { $low_y - $space }]]
    set low_y  [expr { [$outline yMax] - $depth }]
    set high_y [expr { [$outline yMax] + $reach }]
  } else {
    error "macro_pin_blockage: pins of [$inst getName] are not on an edge"
  }
  odb::dbObstruction_create $block $above $low_x $low_y $high_x $high_y
  odb::dbObstruction_create $block $pin_layer {*}$inner
  incr blocked
}
puts "macro_pin_blockage: $blocked macro pin edges blocked on the pin layer and the one above"
