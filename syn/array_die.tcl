# Die of the blend array around its hardened rows (PRE_FLOORPLAN_TCL). The
# rows stand in one column on the right, each PNR_ROW_GAP above the next
# (syn/array_stack.tcl). The shell's cells at CORE_UTILIZATION fill a column
# on their left, never narrower than PNR_BAND_ROOM, and a band above the top
# row holds the lines of RAM macros with their halos and PNR_BAND_ROOM of
# cells for the output buffer. The cell rows in the gaps between the rows and
# in the band are not counted as the shell's room. The run's utilization
# sizes the column only, so the die is given here in its place.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set gap $::env(PNR_ROW_GAP)
set margin $::env(PNR_ARRAY_MARGIN)
set band_room $::env(PNR_BAND_ROOM)
set utilization [expr {$::env(CORE_UTILIZATION) / 100.0}]

# CONTENTS
set rows 0
set cell_area 0.0
set rams [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
  if {[$master getName] eq $::env(PNR_ARRAY_MACRO)} {
    incr rows
    set row_width $width
    set row_height $height
  } elseif {[$master isBlock]} {
    dict lappend rams [regsub -all {\\?\[[0-9]+\\?\]} [$inst getName] ""] [list $width $height]
  } else {
    set cell_area [expr {$cell_area + $width * $height}]
  }
}
if {$rows == 0} {
  error "array_die: no instance of $::env(PNR_ARRAY_MACRO)"
}

# SIZES
# Each row has a gap below it
# Each RAM takes lines of its own over the rows (syn/array_stack.tcl)
set stack_height [expr {$rows * ($row_height + $gap)}]
set band_height $band_room
dict for {key sizes} $rams {
  lassign [lindex $sizes 0] width height
  set per_line [expr {max(1, int($row_width / ($width + 2 * $halo_x)))}]
  set lines [expr {([llength $sizes] + $per_line - 1) / $per_line}]
  set band_height [expr {$band_height + $lines * ($height + 2 * $halo_y)}]
}
set core_height [expr {$stack_height + $band_height}]
set column_width [expr {max($band_room, $cell_area / $utilization / $core_height)}]
set core_width [expr {$column_width + $halo_x + $row_width}]

set die_width [expr {$core_width + 2 * $margin}]
set die_height [expr {$core_height + 2 * $margin}]
set ::env(DIE_AREA) [list 0 0 $die_width $die_height]
set ::env(CORE_AREA) [list $margin $margin [expr {$margin + $core_width}] [expr {$margin + $core_height}]]
unset ::env(CORE_UTILIZATION)

puts [format "array_die: %d rows of %.1f x %.1f um, shell cells %.0f um2, column %.1f um, band %.1f um, die %.1f x %.1f um" \
  $rows $row_width $row_height $cell_area $column_width $band_height $die_width $die_height]
