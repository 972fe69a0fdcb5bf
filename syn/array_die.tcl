# Die of the blend array around its hardened rows (PRE_FLOORPLAN_TCL). The
# rows stand in one column on the right, each PNR_ROW_GAP above the next
# (syn/array_stack.tcl). The shell's cells fill a column on their left, and a
# band above the top row holds the lines of RAM macros with their halos and
# PNR_BAND_ROOM of cells for the output buffer. The cell rows in the gaps
# between the rows and in the band are not counted as the shell's room. The
# run's utilization sizes the column only, so the die is given here in its
# place.
#
# The setup (instance PNR_SETUP_INSTANCE) is placed in a square region at the
# left of the column, level with the middle of the stack. In a column one
# strip wide it was spread over the height of the stack, and its pipeline
# stages stretched with it. The rest of the shell takes a strip between the
# region and the rows' input edge, at least PNR_BAND_ROOM wide, and the room
# above and below the region. Both are sized at CORE_UTILIZATION.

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
set setup_registers {}
set ends {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
  if {[$master getName] eq $::env(PNR_ARRAY_MACRO)} {
    incr rows
    set row_width $width
    set row_height $height
    lappend ends $inst
  } elseif {[$master isBlock]} {
    dict lappend rams [regsub -all {\\?\[[0-9]+\\?\]} [$inst getName] ""] [list $width $height]
    lappend ends $inst
  } else {
    set cell_area [expr {$cell_area + $width * $height}]
    if {[$master isSequential]} {
      if {[string match "$::env(PNR_SETUP_INSTANCE).*" [$inst getName]]} {
        lappend setup_registers $inst
      } else {
        lappend ends $inst
      }
    }
  }
}
if {$rows == 0} {
  error "array_die: no instance of $::env(PNR_ARRAY_MACRO)"
}
if {[llength $setup_registers] == 0} {
  error "array_die: no register of $::env(PNR_SETUP_INSTANCE)"
}

# ROW RESETS
# The release registers of the rows' resets (g_rst_row) stay as synthesized,
# one per row, which placement puts beside the row's pin. The buffers on
# their nets are left to the repair.
set release_registers 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isSequential] && [string match "g_rst_row*" [$inst getName]]} {
    $inst setDoNotTouch 1
    incr release_registers
  }
}
if {$release_registers != $rows} {
  error "array_die: $release_registers row reset registers, expected $rows"
}

# SETUP CELLS
# Synthesis keeps the hierarchy in the register names only. The setup's
# logic is the logic in front of its registers that reaches no other
# register, macro or output port.
proc net_driver {net} {
  global drivers
  if {![info exists drivers($net)]} {
    set drivers($net) ""
    foreach iterm [$net getITerms] {
      if {[$iterm isOutputSignal]} {
        set drivers($net) [$iterm getInst]
        break
      }
    }
  }
  return $drivers($net)
}

proc input_nets {insts} {
  set nets {}
  foreach inst $insts {
    foreach iterm [$inst getITerms] {
      if {[$iterm isInputSignal] && [$iterm getNet] ne "NULL"} {
        lappend nets [$iterm getNet]
      }
    }
  }
  return $nets
}

# Marks the logic behind nets, up to registers, macros and cells in stop
proc mark_fanin {nets mark_name stop_name} {
  upvar $mark_name mark $stop_name stop
  for {set index 0} {$index < [llength $nets]} {incr index} {
    set driver [net_driver [lindex $nets $index]]
    if {$driver eq "" || [info exists mark($driver)] || [info exists stop($driver)]} {
      continue
    }
    set master [$driver getMaster]
    if {[$master isSequential] || [$master isBlock]} {
      continue
    }
    set mark($driver) 1
    lappend nets {*}[input_nets [list $driver]]
  }
}

set output_nets {}
foreach bterm [$block getBTerms] {
  if {[$bterm getIoType] eq "OUTPUT" && [$bterm getNet] ne "NULL"} {
    lappend output_nets [$bterm getNet]
  }
}
array set shared {}
array set setup_logic {}
mark_fanin [concat [input_nets $ends] $output_nets] shared shared

# Cells that an input port drives stay outside the region. Inside it, the
# port's pin lands on the region's edge, where the buffers that layout puts on
# the port's net cannot be placed, and the net zigzags around the region.
foreach bterm [$block getBTerms] {
  if {[$bterm getIoType] eq "INPUT" && [$bterm getNet] ne "NULL"} {
    foreach iterm [[$bterm getNet] getITerms] {
      if {[$iterm isInputSignal]} {
        set shared([$iterm getInst]) 1
      }
    }
  }
}
mark_fanin [input_nets $setup_registers] setup_logic shared

set group [odb::dbGroup_create $block setup]
set setup_area 0.0
foreach inst [concat $setup_registers [array names setup_logic]] {
  $group addInst $inst
  set master [$inst getMaster]
  set setup_area [expr {$setup_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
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
set setup_side [expr {sqrt($setup_area / $utilization)}]
set strip_width [expr {max($band_room, ($cell_area - $setup_area) / $utilization / $core_height)}]
set core_width [expr {$setup_side + $strip_width + $halo_x + $row_width}]

set die_width [expr {$core_width + 2 * $margin}]
set die_height [expr {$core_height + 2 * $margin}]
set ::env(DIE_AREA) [list 0 0 $die_width $die_height]
set ::env(CORE_AREA) [list $margin $margin [expr {$margin + $core_width}] [expr {$margin + $core_height}]]
unset ::env(CORE_UTILIZATION)

# SETUP REGION
# Placement keeps the group's cells, and the cells that repair adds among
# them, inside the region, and every other cell out of it.
set setup_bottom [expr {$margin + max(0.0, ($stack_height - $setup_side) / 2)}]
set region [odb::dbRegion_create $block setup]
odb::dbBox_create $region [expr {round($margin * $dbu)}] [expr {round($setup_bottom * $dbu)}] \
  [expr {round(($margin + $setup_side) * $dbu)}] [expr {round(($setup_bottom + $setup_side) * $dbu)}]
$region addGroup $group

puts [format "array_die: %d rows of %.1f x %.1f um, shell cells %.0f um2, strip %.1f um, band %.1f um, die %.1f x %.1f um" \
  $rows $row_width $row_height $cell_area $strip_width $band_height $die_width $die_height]
puts "array_die: $release_registers row reset registers kept as synthesized"
puts [format "array_die: setup %d cells of %.0f um2 (%d registers) in a region of %.1f um square at y %.1f um" \
  [llength [$group getInsts]] $setup_area [llength $setup_registers] $setup_side $setup_bottom]
