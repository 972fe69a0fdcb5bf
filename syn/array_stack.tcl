# Rows of the blend array (MACRO_PLACEMENT_TCL), stacked in pixel-row order
# on the right of the core with row 0 at the top, under the band of the
# output buffer (see syn/array_die.tcl). The drain chain then runs straight
# up from each row into the one above and from row 0 into the band. Each row
# has PNR_ROW_GAP of cell rows below it, where the ties of the bottom row's
# chain input and the hold cells between rows find room.

proc track_step {block layer_name axis} {
  set layer [[ord::get_db_tech] findLayer $layer_name]
  set grid [$block findTrackGrid $layer]
  if {$grid eq "NULL"} {
    error "array_stack: no track grid on $layer_name"
  }
  set lines [expr {$axis eq "x" ? [$grid getGridX] : [$grid getGridY]}]
  return [expr {[lindex $lines 1] - [lindex $lines 0]}]
}

proc lcm {a b} {
  set x $a
  set y $b
  while {$y != 0} {
    lassign [list $y [expr {$x % $y}]] x y
  }
  return [expr {$a / $x * $b}]
}

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set gap [expr {round($::env(PNR_ROW_GAP) * $dbu)}]

# Row index from the instance name
set rows {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] ne $::env(PNR_ARRAY_MACRO)} {
    continue
  }
  if {![regexp {\[([0-9]+)} [$inst getName] -> index]} {
    error "array_stack: no row index in [$inst getName]"
  }
  lappend rows [list $index $inst]
}
set rows [lsort -integer -index 0 $rows]
set count [llength $rows]
if {$count == 0} {
  error "array_stack: no instance of $::env(PNR_ARRAY_MACRO)"
}

# A row's pins lie on its own M4, M5 and M6 tracks. They meet the array's
# tracks where the row's origin is a whole number of track steps from the
# die's origin.
set step_x [track_step $block M5 x]
set step_y [lcm [track_step $block M4 y] [track_step $block M6 y]]

# STACK
set master [[lindex $rows 0 1] getMaster]
set row_width [$master getWidth]
set row_height [$master getHeight]
set row_x [expr {([$core xMax] - $row_width) / $step_x * $step_x}]
foreach entry $rows {
  lassign $entry index inst
  set level [expr {$count - 1 - $index}]
  set y [expr {([$core yMin] + $gap + $level * ($row_height + $gap)) / $step_y * $step_y}]
  $inst setOrient R0
  $inst setLocation $row_x $y
  $inst setPlacementStatus LOCKED
  if {$index == 0} {
    set band_bottom [expr {$y + $row_height}]
  }
}
if {$band_bottom > [$core yMax] || $row_x < [$core xMin]} {
  error "array_stack: the rows do not fit in the core"
}

# RAM MACROS
# Each RAM (the macros whose names differ only in their indices) takes lines
# of its own at the top of the band, its macros spread evenly over the width
# of the rows in the order of their indices, so that each column of the
# output buffer finds its macros above the lanes that feed it.
set groups [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock] && [$master getName] ne $::env(PNR_ARRAY_MACRO)} {
    set key [regsub -all {\\?\[[0-9]+\\?\]} [$inst getName] ""]
    dict lappend groups $key [list [$inst getName] $inst]
  }
}
set halo_x [expr {round($halo_x * $dbu)}]
set halo_y [expr {round($halo_y * $dbu)}]
set line_top [expr {[$core yMax] - $halo_y}]
set line_right [$core xMax]
set rams 0
foreach key [lsort [dict keys $groups]] {
  set members [lsort -dictionary -index 0 [dict get $groups $key]]
  set master [[lindex $members 0 1] getMaster]
  set width [$master getWidth]
  set height [$master getHeight]
  set per_line [expr {max(1, ($line_right - $row_x) / ($width + 2 * $halo_x))}]
  set pitch [expr {($line_right - $row_x) / min($per_line, [llength $members])}]
  set slot 0
  foreach entry $members {
    if {$slot == $per_line} {
      set slot 0
      set line_top [expr {$line_top - $height - 2 * $halo_y}]
    }
    set inst [lindex $entry 1]
    $inst setOrient R0
    $inst setLocation [expr {$row_x + $slot * $pitch + ($pitch - $width) / 2}] [expr {$line_top - $height}]
    $inst setPlacementStatus LOCKED
    incr slot
    incr rams
  }
  set line_top [expr {$line_top - $height - 2 * $halo_y}]
}
if {$line_top < $band_bottom} {
  error "array_stack: the RAM macros do not fit in the band"
}

puts [format "array_stack: %d rows at x %.3f um, row 0 top at %.3f um, %d RAM macros in %d lines" \
  $count [expr {double($row_x) / $dbu}] [expr {double($band_bottom) / $dbu}] $rams [dict size $groups]]
