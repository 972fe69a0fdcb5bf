# Pin constraints of the lane row (IO_CONSTRAINTS), so that the array can
# stack its rows with short wires between them. The drain chain enters on the
# bottom edge and leaves on the top edge, each output bit straight above the
# input bit of the same index, so that in the stack it meets the input of the
# row above. All other ports go to the left edge, next to the shell.
#
# Each chain port holds PNR_ROW_LANES equal slices, lane 0 in the lowest
# bits, and each lane's slice takes its own stretch of the edge, in lane
# order, so that the array's output buffer finds each lane's chain bits
# together above that lane. Without these stretches the placer spread each
# lane over the middle third of the strip.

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
set lanes $::env(PNR_ROW_LANES)
set stretch [expr {double([$die dx]) / $dbu / $lanes}]

# DRAIN CHAIN
set mirrored {}
array set on_chain {}
for {set lane 0} {$lane < $lanes} {incr lane} {
  set lane_in($lane) {}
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
  if {$width % $lanes != 0} {
    error "row_pins: $in_name has $width bits, not a slice per lane"
  }
  foreach index $indices {
    set in_pin [dict get $in_bits $index]
    set out_pin [dict get $out_bits $index]
    lappend lane_in([expr {$index / ($width / $lanes)}]) $in_pin
    lappend mirrored $in_pin $out_pin
    set on_chain($in_pin) 1
    set on_chain($out_pin) 1
  }
}

for {set lane 0} {$lane < $lanes} {incr lane} {
  set begin [expr {$lane * $stretch}]
  set end [expr {($lane + 1) * $stretch}]
  set_io_pin_constraint -pin_names $lane_in($lane) -region [format "bottom:%.3f-%.3f" $begin $end]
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

puts "row_pins: [array size on_chain] chain pins in $lanes stretches of [format %.1f $stretch] um, [llength $side] ports on the left edge"
