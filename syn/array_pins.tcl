# Pin constraints of the blend array (IO_CONSTRAINTS). The pixel port goes to
# the top edge above the band of the output buffer (syn/array_stack.tcl),
# because its ready reaches the read enables of the band's RAM macros in the
# same clock. On the left edge that path crossed the die. The ready and valid
# pins take the middle of that stretch, so that the ready's net reaches both
# ends of the band over half its width. The tile and row fields, which come
# from registers of the output buffer's control, take the middle beside them,
# and the pixel data, which comes from the RAM outputs, the whole stretch.
#
# The reset port goes to the left edge at a share of the core's height
# (PNR_RESET_PIN_HEIGHT), between the far ends of the output buffer at the
# top right and of the shell and the row resets at the bottom left. Every
# register of the shell and the output buffer takes its reset from the port.
#
# The splat ports go to the left edge just above the setup's region
# (syn/array_die.tcl), where the port registers sit. Pins beside the region
# have their buffers kept out of it, and a token bit there took a chain of 42
# buffers around it and missed setup at WC.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

set row_width ""
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] eq $::env(PNR_ARRAY_MACRO)} {
    set row_width [[$inst getMaster] getWidth]
    break
  }
}
if {$row_width eq ""} {
  error "array_pins: no instance of $::env(PNR_ARRAY_MACRO)"
}
set band_begin [expr {double([$core xMax] - $row_width) / $dbu}]
set band_end [expr {double([$core xMax]) / $dbu}]
set middle [expr {($band_begin + $band_end) / 2}]

# Bits of pix_o from PNR_PIX_DATA_BITS up hold the tile and row fields
set handshake {}
set fields {}
set data {}
foreach bterm [$block getBTerms] {
  set name [$bterm getName]
  if {$name in {pix_ready_i pix_valid_o}} {
    lappend handshake $name
  } elseif {[regexp {^pix_o\[([0-9]+)\]$} $name -> bit]} {
    if {$bit >= $::env(PNR_PIX_DATA_BITS)} {
      lappend fields $name
    } else {
      lappend data $name
    }
  }
}
if {[llength $handshake] != 2 || [llength $data] != $::env(PNR_PIX_DATA_BITS) || [llength $fields] == 0} {
  error "array_pins: the pixel port is incomplete"
}

set region [$block findRegion setup]
if {$region eq "NULL"} {
  error "array_pins: no setup region"
}
set region_top 0
foreach box [$region getBoundaries] {
  set region_top [expr {max($region_top, [$box yMax])}]
}
set splat {}
foreach bterm [$block getBTerms] {
  if {[string match {splat_*} [$bterm getName]]} {
    lappend splat [$bterm getName]
  }
}
if {[llength $splat] == 0} {
  error "array_pins: no splat port"
}
set splat_begin [expr {double($region_top) / $dbu + 2}]
set splat_end [expr {min($splat_begin + $::env(PNR_SPLAT_PINS_SPAN), double([$core yMax]) / $dbu)}]
set_io_pin_constraint -pin_names $splat -region [format "left:%.3f-%.3f" $splat_begin $splat_end]

if {[$block findBTerm rst_ni] eq "NULL"} {
  error "array_pins: no reset port"
}
set reset_y [expr {(double([$core yMin]) + $::env(PNR_RESET_PIN_HEIGHT) * ([$core yMax] - [$core yMin])) / $dbu}]
set_io_pin_constraint -pin_names rst_ni -region [format "left:%.3f-%.3f" [expr {$reset_y - 2}] [expr {$reset_y + 2}]]

set_io_pin_constraint -pin_names $handshake -region [format "top:%.3f-%.3f" [expr {$middle - 10}] [expr {$middle + 10}]]
set_io_pin_constraint -pin_names $fields -region [format "top:%.3f-%.3f" [expr {$middle - 40}] [expr {$middle + 40}]]
set_io_pin_constraint -pin_names $data -region [format "top:%.3f-%.3f" $band_begin $band_end]

puts [format "array_pins: pixel port on the top edge from %.1f to %.1f um, handshake at %.1f um" \
  $band_begin $band_end $middle]
puts [format "array_pins: %d splat pins on the left edge from %.1f to %.1f um" \
  [llength $splat] $splat_begin $splat_end]
puts [format "array_pins: reset pin on the left edge at %.1f um" $reset_y]
