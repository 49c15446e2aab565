# ============================================================================
# pnr_macro_pins.tcl : keep vias off the register file pins
# ============================================================================
# Run after macro placement. Every signal pin of fakeregfile_128x64 lies on
# one edge, on M4, and the macro's own M4 power rails start 0.024 um past
# the pin ends. A via dropped onto a pin in line with a rail has its M4 pad
# closer to the rail than the spacing rule allows, and the router left such
# pads at the pin edges whatever the halo. The layer above the pins is
# therefore blocked over a strip along the pin edge, and the pins are
# reached on their own layer.

set pin_keepout 0.1

set block [ord::get_db_block]
set tech  [ord::get_db_tech]

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![string match fakeregfile_* [$master getName]]} {
    continue
  }

  # Box round every signal pin of the placed macro
  set box {}
  set pin_layer {}
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] in {POWER GROUND}} {
      continue
    }
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach shape [$mpin getGeometry] {
        set pin_layer [$shape getTechLayer]
      }
    }
    set pin_box [$iterm getBBox]
    set corners [list [$pin_box xMin] [$pin_box yMin] [$pin_box xMax] [$pin_box yMax]]
    if {$box eq {}} {
      set box $corners
    } else {
      lassign $box lx ly ux uy
      lassign $corners pin_lx pin_ly pin_ux pin_uy
      set box [list [expr {min($lx, $pin_lx)}] [expr {min($ly, $pin_ly)}] \
        [expr {max($ux, $pin_ux)}] [expr {max($uy, $pin_uy)}]]
    }
  }
  if {$box eq {}} {
    error "pnr_macro_pins.tcl: [$inst getName] has no signal pins"
  }

  set via_layer [$tech findRoutingLayer [expr {[$pin_layer getRoutingLevel] + 1}]]
  set margin [ord::microns_to_dbu $pin_keepout]
  lassign $box lx ly ux uy
  odb::dbObstruction_create $block $via_layer \
    [expr {$lx - $margin}] [expr {$ly - $margin}] [expr {$ux + $margin}] [expr {$uy + $margin}]

  puts [format "pin strip of %s: %s from (%.3f %.3f) to (%.3f %.3f)" [$inst getName] \
    [$via_layer getName] [ord::dbu_to_microns [expr {$lx - $margin}]] \
    [ord::dbu_to_microns [expr {$ly - $margin}]] [ord::dbu_to_microns [expr {$ux + $margin}]] \
    [ord::dbu_to_microns [expr {$uy + $margin}]]]
}
