# Pin constraints of the lane row (IO_CONSTRAINTS), so that the array can
# stack its rows with short wires between them. The drain chain enters on the
# bottom edge and leaves on the top edge, each output bit straight above the
# input bit of the same index, so that in the stack it meets the input of the
# row above. All other ports go to the left edge, next to the shell.
#
# Each chain port holds PNR_ROW_LANES equal slices, lane 0 in the lowest
# bits, and each slice takes its own stretch of the edge, in order. With one
# stretch per lane, each lane's chain bits stand together above that lane,
# where the array's output buffer takes them. With one stretch for the whole
# edge the placer mixes the lanes over the middle of the strip.

# Bits of a port by index; a scalar port has index 0
proc port_bits {block name} {
  set bits {}
  foreach bterm [$block getBTerms] {
    set term [$bterm getName]
    if {$term eq $name} {
      dict set bits 0 $term
    } elseif {[regexp {^(.*)\[([0-9]+)\]$} $term -> base index] && $base eq $name} {
      dict set bits $index $term
    }
  }
  if {[dict size $bits] == 0} {
    error "row_pins: no port $name"
  }
  return $bits
}

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set stretches $::env(PNR_ROW_LANES)
set length [expr {double([$die dx]) / $dbu / $stretches}]

# DRAIN CHAIN
set mirrored {}
array set on_chain {}
for {set stretch 0} {$stretch < $stretches} {incr stretch} {
  set stretch_in($stretch) {}
}
foreach pair $::env(PNR_CHAIN_PORTS) {
  lassign [split $pair :] in_name out_name
  set in_bits [port_bits $block $in_name]
  set out_bits [port_bits $block $out_name]
  set indices [lsort -integer [dict keys $in_bits]]
  if {$indices ne [lsort -integer [dict keys $out_bits]]} {
    error "row_pins: $in_name and $out_name differ in their bits"
  }
  set width [llength $indices]
  if {$width % $stretches != 0} {
    error "row_pins: $in_name has $width bits, not a slice per stretch"
  }
  foreach index $indices {
    set in_pin [dict get $in_bits $index]
    set out_pin [dict get $out_bits $index]
    lappend stretch_in([expr {$index / ($width / $stretches)}]) $in_pin
    lappend mirrored $in_pin $out_pin
    set on_chain($in_pin) 1
    set on_chain($out_pin) 1
  }
}

for {set stretch 0} {$stretch < $stretches} {incr stretch} {
  set begin [expr {$stretch * $length}]
  set end [expr {($stretch + 1) * $length}]
  set_io_pin_constraint -pin_names $stretch_in($stretch) -region [format "bottom:%.3f-%.3f" $begin $end]
}
set_io_pin_constraint -mirrored_pins $mirrored

# SHELL SIDE
set side {}
foreach bterm [$block getBTerms] {
  if {[$bterm getSigType] in {POWER GROUND}} {
    continue
  }
  set name [$bterm getName]
  if {![info exists on_chain($name)]} {
    lappend side $name
  }
}
set_io_pin_constraint -pin_names $side -region left:*

puts "row_pins: [array size on_chain] chain pins in $stretches stretches of [format %.1f $length] um, [llength $side] ports on the left edge"
