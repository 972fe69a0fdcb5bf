# Pin constraints of the blend array (IO_CONSTRAINTS). The pixel port goes to
# the top edge, above the band of the output buffer, because its ready reaches
# the buffer's RAM read enables in the same clock. With the pins on the left
# edge that path crossed the die and missed setup at WC by 468.7 ps.
set block [ord::get_db_block]
set pixel_pins {}
foreach bterm [$block getBTerms] {
  if {[string match pix_* [$bterm getName]]} {
    lappend pixel_pins [$bterm getName]
  }
}
if {[llength $pixel_pins] == 0} {
  error "array_pins: no pixel port"
}
set_io_pin_constraint -pin_names $pixel_pins -region top:*
