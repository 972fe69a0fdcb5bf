# Pin constraints of the lane row (IO_CONSTRAINTS), so that the array can
# stack its rows with short wires between them. The drain chain enters on the
# bottom edge and leaves on the top edge, each output bit straight above the
# input bit of the same index, so that in the stack it meets the input of the
# row above. All other ports go to the left edge, next to the shell.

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

# DRAIN CHAIN
set chain_in {}
set mirrored {}
array set on_chain {}
foreach pair $::env(PNR_CHAIN_PORTS) {
  lassign [split $pair :] in_name out_name
  set in_bits [port_bits $block $in_name]
  set out_bits [port_bits $block $out_name]
  if {[lsort -integer [dict keys $in_bits]] ne [lsort -integer [dict keys $out_bits]]} {
    error "row_pins: $in_name and $out_name differ in their bits"
  }
  foreach index [lsort -integer [dict keys $in_bits]] {
    set in_pin [dict get $in_bits $index]
    set out_pin [dict get $out_bits $index]
    lappend chain_in $in_pin
    lappend mirrored $in_pin $out_pin
    set on_chain($in_pin) 1
    set on_chain($out_pin) 1
  }
}

set_io_pin_constraint -pin_names $chain_in -region bottom:*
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

puts "row_pins: [llength $chain_in] chain bits bottom to top, [llength $side] ports on the left edge"
