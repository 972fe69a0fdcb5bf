# $corners: names of the corners; each gets its worst and total slack of both
# kinds, and its worst paths, in OUTDIR.
proc write_corner_reports {corners outdir} {
  set channel [open $outdir/signoff.txt w]
  foreach corner $corners {
    set scene [sta::find_corner $corner]
    foreach {check min_max} {setup max hold min} {
      set worst [sta::time_sta_ui [sta::worst_slack_scene $scene $min_max]]
      set total [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $scene $min_max]]
      puts $channel [format "corner %s %s worst %.2f tns %.2f" $corner $check $worst $total]
    }

    # Recovery and removal at the asynchronous reset pins; a corner with none fails the report
    set async_pins [all_registers -async_pins]
    foreach {check min_max} {recovery max removal min} {
      set worst ""
      foreach path_end [find_timing_paths -corner $corner -path_delay $min_max -to $async_pins \
          -group_path_count 1 -endpoint_path_count 1] {
        if {[$path_end check_role] eq $check} {
          set slack [sta::time_sta_ui [$path_end slack]]
          if {$worst eq "" || $slack < $worst} {
            set worst $slack
          }
        }
      }
      if {$worst ne ""} {
        puts $channel [format "corner %s %s worst %.2f" $corner $check $worst]
      }
    }
    report_checks -corner $corner -path_delay max -to $async_pins -group_path_count 3 \
      > $outdir/paths_recovery_$corner.txt
    report_checks -corner $corner -path_delay min -to $async_pins -group_path_count 3 \
      > $outdir/paths_removal_$corner.txt
    report_checks -corner $corner -path_delay max -group_path_count 5 \
      > $outdir/paths_setup_$corner.txt
    report_checks -corner $corner -path_delay min -group_path_count 5 \
      > $outdir/paths_hold_$corner.txt
  }
  close $channel
}

# LAYOUT
# Sourced by the flow once the routed design is loaded and extracted
if {![info exists ::env(STA_NETLIST)]} {
  # The flow clears CORNERS before this stage, so the names come from the timer
  set corners {}
  foreach corner [sta::corners] {
    lappend corners [$corner name]
  }
  write_corner_reports $corners $::env(REPORTS_DIR)

  set block [ord::get_db_block]
  set channel [open $::env(REPORTS_DIR)/signoff.txt a]

  # Cells and area without fill, tap and end cells, macros counted apart
  set cells 0
  set macros 0
  set area 0.0
  set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set type [$master getType]
    if {[string match CORE_SPACER* $type] || [string match CORE_WELLTAP* $type] ||
        [string match ENDCAP* $type]} {
      continue
    }
    if {[string match BLOCK* $type]} {
      incr macros
    }
    incr cells
    set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  }
  puts $channel "cells $cells"
  puts $channel [format "area %.1f" $area]
  puts $channel "macros $macros"

  # Signal nets with two or more pins and no wire
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
      continue
    }
    if {[$net getITermCount] + [$net getBTermCount] < 2} {
      continue
    }
    if {[$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  puts $channel "unrouted nets $unrouted"
  close $channel
  return
}

# NETLIST
# The reset net has no buffer tree before layout, so recovery and removal are
# left to the layout runs.
set sta_recovery_removal_checks_enabled 0

# LEF views are read only where the router needs them (remove_buffers, the
# row's abstract), since a timing run links from Liberty alone. A block named
# by STA_BLOCK (the row) comes in as its abstract and timing models.
if {[info exists ::env(STA_MODEL)] || [info exists ::env(STA_MAX_FANOUT)]} {
  foreach lef $::env(STA_LEFS) {
    read_lef $lef
  }
}
if {[info exists ::env(STA_BLOCK)]} {
  read_lef $::env(STA_BLOCK).lef
}
define_corners slow fast
foreach lib $::env(STA_SLOW_LIBS) {
  read_liberty -corner slow $lib
}
foreach lib $::env(STA_FAST_LIBS) {
  read_liberty -corner fast $lib
}
if {[info exists ::env(STA_BLOCK)]} {
  read_liberty -corner slow $::env(STA_BLOCK)_slow.lib
  read_liberty -corner fast $::env(STA_BLOCK)_fast.lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# TIMING MODEL
# The arcs leave out the delays that the constraints give the ports, so the
# block that holds the cell times them with its own drivers and loads.
if {[info exists ::env(STA_MODEL)]} {
  set top $::env(STA_TOP)
  foreach corner {slow fast} {
    write_timing_model -corner $corner -cell_name $top -library_name ${top}_$corner \
      $::env(STA_MODEL)_$corner.lib
  }

  # The abstract of an unplaced floorplan only lets the array link with LEF
  # views. Its size and pin places are not those of the row's layout.
  initialize_floorplan -utilization 50 -core_space 2 -site asap7sc7p5t
  make_tracks
  place_pins -hor_layers M4 -ver_layers M5
  write_abstract_lef $::env(STA_MODEL).lef
  exit
}

# Setup is worst at the slow corner and hold at the fast one
set outdir $::env(STA_OUTDIR)
report_checks -corner slow -path_delay max -group_path_count 5 > $outdir/sta_setup_slow.txt
report_checks -corner fast -path_delay min -group_path_count 5 > $outdir/sta_hold_fast.txt
report_worst_slack -max > $outdir/sta_summary.txt
report_worst_slack -min >> $outdir/sta_summary.txt
report_tns -max >> $outdir/sta_summary.txt
report_tns -min >> $outdir/sta_summary.txt

# FAN-OUT
# Synthesis leaves buffer trees on wide nets for layout to remove and build
# again, and they would hide the loads behind them, so they go first. The
# timer leaves clock nets out of the limit. The reset is held inactive, which
# makes its net a constant, and constant nets are left out as well.
#
# Only nets driven by a register are held to the limit. Layout buffers and
# repairs the gate nets, which are counted apart. A net behind an inverter or
# buffer whose input a register drives counts as that register's net.
#
# A register net whose whole fan-out cone ends in the first stage of one
# binary32 multiplier is an operand net and takes the wider limit of
# STA_OPERAND_MAX_FANOUT, because each operand bit spreads across the other
# operand's width inside the partial products by construction. The gates
# carry no instance path, so the registers that they reach tell the class.
set operand_stage_pattern \
  {^(.+)\.(exp_q|sign_q|zero_q|inf_q|nan_q|g_halves\.part_hi_q|g_halves\.part_lo_q|g_split\.slice_q)(\[[0-9]+\])*(\$.*)?$}

# $pin: the driver of a violating net; "register", "gate" or "other" (ports,
# macros and the row's cells), and the register it counts for
proc fanout_driver_kind {pin} {
  set cells [get_cells -quiet -of_objects $pin]
  if {[llength $cells] != 1} {
    return [list other {}]
  }
  if {[llength [get_cells -quiet -filter is_sequential $cells]] == 1} {
    return [list register [get_full_name $cells]]
  }
  if {![get_property $cells is_inverter] && ![get_property $cells is_buffer]} {
    set cell [get_lib_cells -quiet -of_objects $cells]
    if {[llength $cell] == 1} {
      return [list gate {}]
    }
    return [list other {}]
  }
  set input [get_pins -of_objects $cells -filter "direction == input"]
  set net [get_nets -quiet -of_objects $input]
  if {[llength $net] == 1} {
    foreach source [get_pins -quiet -of_objects $net -filter "direction == output"] {
      set source_cell [get_cells -quiet -of_objects $source]
      if {[llength [get_cells -quiet -filter is_sequential $source_cell]] == 1} {
        return [list register [get_full_name $source_cell]]
      }
    }
  }
  return [list gate {}]
}

# $pin: the driver of a register net; the multiplier instance in whose first
# stage every register reached through its gates lies, or "" where one lies
# elsewhere or a port, a macro or a cell of no library is reached first
proc fanout_operand_of {pin} {
  set instance ""
  set seen [dict create]
  set nets [get_nets -of_objects $pin]
  while {[llength $nets] > 0} {
    set next {}
    foreach net $nets {
      if {[llength [get_ports -quiet -of_objects $net]] > 0} {
        return ""
      }
      foreach load [get_pins -quiet -of_objects $net -filter "direction == input"] {
        set cell [get_cells -of_objects $load]
        set name [get_full_name $cell]
        if {[dict exists $seen $name]} {
          continue
        }
        dict set seen $name 1
        if {[dict size $seen] > 20000} {
          return ""
        }
        if {[llength [get_cells -quiet -filter is_sequential $cell]] == 1} {
          if {![regexp $::operand_stage_pattern $name -> prefix]} {
            return ""
          }
          if {$instance eq ""} {
            set instance $prefix
          } elseif {$instance ne $prefix} {
            return ""
          }
          continue
        }
        if {[llength [get_lib_cells -quiet -of_objects $cell]] != 1 ||
            [get_property $cell is_memory]} {
          return ""
        }
        foreach output [get_pins -quiet -of_objects $cell -filter "direction == output"] {
          lappend next [get_nets -quiet -of_objects $output]
        }
      }
    }
    set nets [concat {*}$next]
  }
  if {$instance eq ""} {
    error "fan-out: no register behind [get_full_name $pin]"
  }
  return $instance
}

if {[info exists ::env(STA_MAX_FANOUT)]} {
  if {![info exists ::env(STA_OPERAND_MAX_FANOUT)]} {
    error "fan-out: STA_OPERAND_MAX_FANOUT is not set"
  }
  set operand_limit $::env(STA_OPERAND_MAX_FANOUT)
  remove_buffers
  set_case_analysis 1 [get_ports rst_ni]
  set_max_fanout $::env(STA_MAX_FANOUT) [current_design]
  report_check_types -max_fanout -violators > $outdir/fanout.txt
  set violations [sta::max_fanout_violation_count]

  # Each violator line of the report, sorted by the kind of its driver
  set channel [open $outdir/fanout.txt r]
  set lines [split [read $channel] "\n"]
  close $channel
  set counts [dict create register 0 gate 0 other 0 operand 0 operand_over 0]
  set largest [dict create register 0 gate 0 other 0 operand 0]
  set register_lines {}
  set operand_lines {}
  set parsed 0
  foreach line $lines {
    if {![string match "*VIOLATED*" $line]} {
      continue
    }
    if {![regexp {^(\S+)\s+(\d+)\s+(\d+)\s+-?\d+ \(VIOLATED\)$} $line -> name limit loads]} {
      error "fan-out: unparsed line of the report: $line"
    }
    set pin [get_pins -quiet $name]
    if {[llength $pin] == 0} {
      set pin [get_ports -quiet $name]
    }
    if {[llength $pin] != 1} {
      error "fan-out: driver $name of the report not found"
    }
    lassign [fanout_driver_kind $pin] kind register
    if {$kind eq "register"} {
      set multiplier [fanout_operand_of $pin]
      if {$multiplier ne ""} {
        set kind operand
        lappend operand_lines [format "%-60s %-60s %-24s %6d" $register $name $multiplier $loads]
        if {$loads > $operand_limit} {
          dict incr counts operand_over
        }
      } else {
        lappend register_lines [format "%-60s %-60s %6d" $register $name $loads]
      }
    }
    dict incr counts $kind
    if {$loads > [dict get $largest $kind]} {
      dict set largest $kind $loads
    }
    incr parsed
  }
  if {$parsed != $violations} {
    error "fan-out: $parsed violator lines in the report against $violations violations"
  }

  set channel [open $outdir/fanout.txt a]
  puts $channel ""
  puts $channel "Register nets over the limit"
  puts $channel [format "%-60s %-60s %6s" Register Driver Fanout]
  foreach line $register_lines {
    puts $channel $line
  }
  puts $channel ""
  puts $channel "Operand nets of one multiplier"
  puts $channel [format "%-60s %-60s %-24s %6s" Register Driver Multiplier Fanout]
  foreach line $operand_lines {
    puts $channel $line
  }
  puts $channel ""
  puts $channel "max fanout violations $violations"
  puts $channel "register nets over the limit [dict get $counts register]"
  puts $channel "gate nets over the limit [dict get $counts gate]"
  puts $channel "other nets over the limit [dict get $counts other]"
  puts $channel "operand nets over the register limit [dict get $counts operand]"
  puts $channel "operand nets over the limit [dict get $counts operand_over]"
  foreach kind {register gate other operand} {
    puts $channel "largest $kind fanout [dict get $largest $kind]"
  }
  puts $channel "operand limit $operand_limit"
  close $channel
}
