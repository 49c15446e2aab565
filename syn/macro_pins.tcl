# ============================================================================
# macro_pins.tcl : pin access of the register-file macros
# ============================================================================
# Run after macro placement. The M4 pins of a register file sit in one
# column at its edge, 0.144 um apart. Where that column lies on an M5 track
# the router reaches the pins by vias from M5 and leaves shorts between the
# M5 stubs of neighbouring pins, so each macro is moved by less than a pitch
# to put its pins halfway between M5 tracks and on the M4 tracks, where they
# are reached along M4 from outside the macro.

set block [ord::get_db_block]
set tech  [ord::get_db_tech]
set core  [$block getCoreArea]

# Track origin and pitch of a layer along x or y
proc track_pattern {block tech layer_name axis} {
  set grid [$block findTrackGrid [$tech findLayer $layer_name]]
  set coords [expr {$axis eq "x" ? [$grid getGridX] : [$grid getGridY]}]
  return [list [lindex $coords 0] [expr {[lindex $coords 1] - [lindex $coords 0]}]]
}

# Shift that puts a pin centre on the nearest point of a pattern, keeping
# the macro inside the core
proc pattern_shift {centre origin pitch low high low_edge high_edge} {
  set shift [expr {$origin + round(double($centre - $origin) / $pitch) * $pitch - $centre}]
  if {$low_edge + $shift < $low} {
    incr shift $pitch
  } elseif {$high_edge + $shift > $high} {
    incr shift [expr {-$pitch}]
  }
  return $shift
}

lassign [track_pattern $block $tech M5 x] x_origin x_pitch
lassign [track_pattern $block $tech M4 y] y_origin y_pitch
set x_between [expr {$x_origin + $x_pitch / 2}]

set count 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set pin ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] eq "SIGNAL"} {
      set pin [$iterm getBBox]
      break
    }
  }
  if {$pin eq ""} {
    continue
  }
  set box [$inst getBBox]
  set dx [pattern_shift [expr {([$pin xMin] + [$pin xMax]) / 2}] $x_between $x_pitch \
            [$core xMin] [$core xMax] [$box xMin] [$box xMax]]
  set dy [pattern_shift [expr {([$pin yMin] + [$pin yMax]) / 2}] $y_origin $y_pitch \
            [$core yMin] [$core yMax] [$box yMin] [$box yMax]]
  if {$dx != 0 || $dy != 0} {
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    lassign [$inst getLocation] x y
    $inst setLocation [expr {$x + $dx}] [expr {$y + $dy}]
    $inst setPlacementStatus $status
  }
  incr count
}
puts "macro_pins: $count macros with their pins between the M5 tracks and on the M4 tracks"
