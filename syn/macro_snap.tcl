# Shift every macro by less than one track pitch so that its signal pins lie
# on the tracks of their own layer and halfway between the tracks of the layer
# above. The fakeregfile_128x64 view starts its M4 supply straps 24 nm past
# the inner end of each M4 pin, so a via dropped onto a pin from an M5 track
# places its M4 pad against a strap. Halfway between M5 tracks, the nearest
# via sits just outside the macro edge and overlaps the pin with the part of
# its pad that lies outside the macro, clear of the straps.

proc track_pattern {block layer axis} {
  set grid [$block findTrackGrid $layer]
  if {$grid eq "NULL"} {
    error "macro_snap: no track grid on [$layer getName]"
  }
  set lines [expr {$axis eq "x" ? [$grid getGridX] : [$grid getGridY]}]
  if {[llength $lines] < 2} {
    error "macro_snap: too few [$layer getName] tracks"
  }
  set origin [lindex $lines 0]
  return [list $origin [expr {[lindex $lines 1] - $origin}]]
}

# Signed distance from target to the nearest point of the pattern, at most half a step
proc grid_shift {value origin step target} {
  set shift [expr {($origin + $target - $value) % $step}]
  if {$shift > $step / 2} {
    set shift [expr {$shift - $step}]
  }
  return $shift
}

proc signal_pin_box {inst} {
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
      continue
    }
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach box [$mpin getGeometry] {
        set layer [$box getTechLayer]
        if {$layer ne "NULL" && [$layer getType] eq "ROUTING"} {
          return [list $layer [$iterm getBBox]]
        }
      }
    }
  }
  return {}
}

set block [ord::get_db_block]
set tech [ord::get_db_tech]
# Spacing of single cuts on the pin layer's cut layer, the default of the
# platform's V4 spacing table (34 nm), in database units
set cut_spacing [expr {round(0.034 * [$block getDbUnitsPerMicron])}]
set core [$block getCoreArea]
set moved 0

foreach inst [$block getInsts] {
  if {![string match BLOCK* [[$inst getMaster] getType]]} {
    continue
  }

  # Hardened blocks keep their own pin pattern
  if {![string match fake* [[$inst getMaster] getName]]} {
    continue
  }
  set found [signal_pin_box $inst]
  if {$found eq ""} {
    continue
  }
  lassign $found layer pin_box
  set above [$tech findRoutingLayer [expr {[$layer getRoutingLevel] + 1}]]
  if {[$layer getDirection] ne "HORIZONTAL" || $above eq "NULL"} {
    continue
  }

  # Horizontal pin layer: y on its own tracks, x between the tracks above
  set center_x [expr {([$pin_box xMin] + [$pin_box xMax]) / 2}]
  set center_y [expr {([$pin_box yMin] + [$pin_box yMax]) / 2}]
  lassign [track_pattern $block $layer y] origin_y step_y
  lassign [track_pattern $block $above x] origin_x step_x
  set shift_y [grid_shift $center_y $origin_y $step_y 0]
  set shift_x [grid_shift $center_x $origin_x $step_x [expr {$step_x / 2}]]

  # Stay inside the core by taking the other grid point where needed
  set box [$inst getBBox]
  if {[$box xMin] + $shift_x < [$core xMin]} { incr shift_x $step_x }
  if {[$box xMax] + $shift_x > [$core xMax]} { incr shift_x -$step_x }
  if {[$box yMin] + $shift_y < [$core yMin]} { incr shift_y $step_y }
  if {[$box yMax] + $shift_y > [$core yMax]} { incr shift_y -$step_y }

  # No via on the pin or on the first track inside its edge, whose pads would
  # reach the straps. The blockage starts one cut spacing inside the cut of
  # the via on the first track outside the edge, whose pad overlaps the pin,
  # so that via stays legal. The cut is as wide as the pin.
  set cut [$layer getUpperLayer]
  set pin_width [expr {[$pin_box xMax] - [$pin_box xMin]}]
  set near [expr {[$pin_box xMin] - [[$inst getBBox] xMin] < $pin_width}]
  set center_shifted [expr {$center_x + $shift_x}]
  if {$near} {
    set inner_x [expr {$center_shifted - $step_x / 2 + $pin_width / 2 + $cut_spacing}]
  } else {
    set inner_x [expr {$center_shifted + $step_x / 2 - $pin_width / 2 - $cut_spacing - 2 * $pin_width}]
  }
  odb::dbObstruction_create $block $cut $inner_x [expr {[$box yMin] + $shift_y}] \
    [expr {$inner_x + 2 * $pin_width}] [expr {[$box yMax] + $shift_y}]

  if {$shift_x == 0 && $shift_y == 0} {
    continue
  }

  # A locked instance refuses a new origin
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  lassign [$inst getLocation] x y
  $inst setLocation [expr {$x + $shift_x}] [expr {$y + $shift_y}]
  $inst setPlacementStatus $status
  incr moved
}

puts "macro_snap: $moved macros moved onto the pin tracks"
