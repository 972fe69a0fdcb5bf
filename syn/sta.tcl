# The reset tree is built in layout, so recovery and removal wait for it
set sta_recovery_removal_checks_enabled 0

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
define_corners slow fast
foreach lib $::env(STA_SLOW_LIBS) {
  read_liberty -corner slow $lib
}
foreach lib $::env(STA_FAST_LIBS) {
  read_liberty -corner fast $lib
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
  exit
}

set outdir $::env(STA_OUTDIR)
report_checks -corner slow -path_delay max -group_path_count 5 > $outdir/sta_setup_slow.txt
report_checks -corner fast -path_delay min -group_path_count 5 > $outdir/sta_hold_fast.txt

# REGISTERED UNIT PORTS
# The unit runs give these ports 250 ps (reg_max of the constraints) in place
# of the 600 ps port budget. Here the paths behind each are timed inside the
# block. Only registers and macros keep the names of their units in the flat
# netlist, so the port is placed by the cells: an input after the source
# register and the buffers and inverters that follow it, and an output before
# the buffers, the inverters and one enable cell in front of the capture
# register. The figure is the arrival at that pin for an input, and for an
# output the delay from that pin to the register with its setup time. The
# netlist has no wires and no buffer trees yet, so both miss the tree that
# carries the signal across the block.
proc is_buffer {point} {
  set cell [get_property [[$point pin] instance] ref_name]
  return [expr {[string match BUF* $cell] || [string match INV* $cell] || [string match HB* $cell]}]
}

proc is_output {point} {
  return [expr {[get_property [$point pin] direction] eq "output"}]
}

# The point of a path that stands for the unit port, from the points that run
# from the register's output to the end
proc port_point {points direction} {
  if {$direction eq "in"} {
    foreach point [lrange $points 1 end] {
      if {![is_output $point] && ![is_buffer $point]} {
        return $point
      }
    }
    return [lindex $points end]
  }
  set enable_seen 0
  foreach point [lreverse [lrange $points 0 end-1]] {
    if {![is_output $point] || [is_buffer $point]} {
      continue
    }
    if {!$enable_seen} {
      set enable_seen 1
      continue
    }
    return $point
  }
  return [lindex $points 0]
}

if {[info exists ::env(STA_BORDERS)]} {
  set period [sta::time_sta_ui [[lindex [all_clocks] 0] period]]
  set paths_per_border 200

  # port, direction, registers outside the unit, prefix of the unit's cells
  set borders {
    {job_i in u_ctrl.u_seq.job_q* u_fetch.}
    {job_i in u_ctrl.u_seq.job_q* u_project.}
    {job_i in u_ctrl.u_seq.job_q* u_sh.}
    {job_i in u_ctrl.u_seq.job_q* u_binner.}
    {job_i in u_ctrl.u_seq.job_q* u_sorter.}
    {job_i in u_ctrl.u_seq.job_q* u_splat_fetch.}
    {job_i in u_ctrl.u_seq.job_q* u_raster.}
    {job_i in u_ctrl.u_seq.job_q* u_tile_writer.}
    {rd_weight_i in u_ctrl.u_regs.rd_weight_q* u_mem_port.}
    {wr_weight_i in u_ctrl.u_regs.wr_weight_q* u_mem_port.}
    {rd_req_i[0] in {u_fetch.req_valid_q* u_fetch.req_q*} u_mem_port.}
    {rd_req_i[2] in {u_sorter.req_valid_q* u_sorter.req_q*} u_mem_port.}
    {term_seq_i in u_raster.u_ctrl.cur_tile_q* u_splat_fetch.}
    {term_seq_i in u_raster.u_ctrl.cur_tile_q* u_sorter.}
    {mem_err_o out {u_ctrl.u_regs.memerr_write_q* u_ctrl.u_regs.memerr_client_q*
      u_ctrl.u_regs.memerr_addr_q*} u_mem_port.}
    {rd_beat_o[0] out {u_fetch.beat0_q* u_fetch.raw_q*} u_mem_port.}
    {perf_gather_o out u_ctrl.u_perf.event_q* u_splat_fetch.}
  }

  set channel [open $::env(STA_BORDERS) w]
  set columns "%-14s %-4s %-14s %6s %8s %8s %6s %s"
  puts $channel [format $columns port dir unit paths delay slack fanout pin]
  foreach border $borders {
    lassign $border port direction registers prefix
    set unit [string trimright $prefix .]
    set cells [get_cells -quiet $registers]
    if {[llength $cells] == 0} {
      puts $channel [format $columns $port $direction $unit 0 - - - "no register fits $registers"]
      continue
    }
    set unit_cells [get_cells -quiet $prefix*]
    if {$direction eq "in"} {
      set ends [find_timing_paths -from $cells -to $unit_cells -path_delay max \
        -group_path_count $paths_per_border -endpoint_path_count 1 -corner slow]
    } else {
      set ends [find_timing_paths -from $unit_cells -to $cells -path_delay max \
        -group_path_count $paths_per_border -endpoint_path_count 1 -corner slow]
    }
    if {[llength $ends] == 0} {
      puts $channel [format $columns $port $direction $unit 0 - - - "no path into the unit"]
      continue
    }

    set worst ""
    set worst_pin ""
    set worst_slack ""
    foreach end $ends {
      set slack [sta::time_sta_ui [$end slack]]
      if {$worst_slack eq "" || $slack < $worst_slack} {
        set worst_slack $slack
      }
      set points [$end points]
      set point [port_point $points $direction]
      set pin [$point pin]
      set arrival [sta::time_sta_ui [$point arrival]]
      if {$direction eq "in"} {
        set delay $arrival
      } else {
        set delay [expr {[sta::time_sta_ui [[lindex $points end] arrival]] - $arrival +
          [sta::time_sta_ui [$end margin]]}]
      }
      if {$worst eq "" || $delay > $worst} {
        set worst $delay
        set worst_pin $pin
      }
    }
    set fanout [expr {[llength [get_pins -of_objects [get_nets -of_objects $worst_pin]]] - 1}]
    puts $channel [format "%-14s %-4s %-14s %6d %8.1f %8.1f %6d %s" $port $direction $unit \
      [llength $ends] $worst $worst_slack $fanout [get_full_name $worst_pin]]
  }
  close $channel
}

# NET LOADS
# A load is a pin behind any buffers and inverters. Clock pins and the
# asynchronous set and clear pins of registers are not counted, so clock and
# reset nets do not show as loads of the registers that drive them.
proc is_repeater {cell} {
  set name [get_property $cell ref_name]
  return [expr {[string match BUF* $name] || [string match INV* $name] || [string match HB* $name]}]
}

proc is_register {cell} {
  return [string match DFF* [get_property $cell ref_name]]
}

proc is_data_pin {pin} {
  return [expr {[is_register [$pin instance]] && [get_property $pin lib_pin_name] eq "D"}]
}

# Load pins and output ports of a net, behind buffers and inverters
proc net_loads {net pins_var ports_var} {
  upvar $pins_var pins $ports_var ports
  set pins {}
  set ports {}
  set nets [list $net]
  while {[llength $nets] > 0} {
    set nets [lassign $nets net]
    foreach pin [get_pins -quiet -of_objects $net -filter "direction==input"] {
      set cell [$pin instance]
      if {[is_repeater $cell]} {
        foreach out [get_pins -of_objects $cell -filter "direction==output"] {
          set next [get_nets -quiet -of_objects $out]
          if {$next ne ""} {
            lappend nets $next
          }
        }
      } elseif {![get_property $pin is_clock] &&
                [get_property $pin lib_pin_name] ni {SETN RESETN}} {
        lappend pins $pin
      }
    }
    foreach port [get_ports -quiet -of_objects $net -filter "direction==output"] {
      lappend ports $port
    }
  }
}

# The cell or input port that drives a net, before any buffers and
# inverters, as {kind name}: register, cell (another cell), input or constant
proc net_source {net row_ref} {
  while {1} {
    set driver [get_pins -quiet -of_objects $net -filter "direction==output"]
    if {[llength $driver] == 0} {
      set port [get_ports -quiet -of_objects $net -filter "direction==input"]
      if {[llength $port] > 0} {
        return [list input [get_full_name [lindex $port 0]]]
      }
      return [list constant [get_full_name $net]]
    }
    set cell [[lindex $driver 0] instance]
    if {![is_repeater $cell]} {
      break
    }
    set net [get_nets -quiet -of_objects [get_pins -of_objects $cell -filter "direction==input"]]
    if {$net eq ""} {
      return [list constant [get_full_name $cell]]
    }
  }
  if {[is_register $cell]} {
    return [list register [get_full_name $cell]]
  }
  if {[string match TIE* [get_property $cell ref_name]]} {
    return [list constant [get_full_name $cell]]
  }
  if {[string match $row_ref [get_property $cell ref_name]]} {
    return [list row [get_full_name $cell]]
  }
  return [list cell [get_full_name $cell]]
}

# Loads of all outputs of a register
proc register_loads {cell pins_var ports_var} {
  upvar $pins_var pins $ports_var ports
  set pins {}
  set ports {}
  foreach out [get_pins -of_objects $cell -filter "direction==output"] {
    set net [get_nets -quiet -of_objects $out]
    if {$net ne ""} {
      net_loads $net out_pins out_ports
      lappend pins {*}$out_pins
      lappend ports {*}$out_ports
    }
  }
}

# Loads of the source of a net, the cell before any buffers and inverters
proc source_loads {net pins_var ports_var} {
  upvar $pins_var pins $ports_var ports
  while {1} {
    set driver [get_pins -quiet -of_objects $net -filter "direction==output"]
    if {[llength $driver] == 0} {
      break
    }
    set cell [[lindex $driver 0] instance]
    if {![is_repeater $cell]} {
      break
    }
    set before [get_nets -quiet -of_objects [get_pins -of_objects $cell -filter "direction==input"]]
    if {$before eq ""} {
      break
    }
    set net $before
  }
  net_loads $net pins ports
}

# The kinds of a list of load pins, as "registers 2, logic 14"
proc load_kinds {pins row_ref} {
  set counts [dict create]
  foreach pin $pins {
    set cell [$pin instance]
    set ref [get_property $cell ref_name]
    if {[is_data_pin $pin]} {
      set kind registers
    } elseif {[is_register $cell]} {
      set kind "register controls"
    } elseif {[string match $row_ref $ref]} {
      set kind "row pins"
    } elseif {[string match fake* $ref]} {
      set kind "macro pins"
    } else {
      set kind logic
    }
    dict incr counts $kind
  }
  set words {}
  dict for {kind count} $counts {
    lappend words "$kind $count"
  }
  return [join $words ", "]
}

# Names of the first registers among load pins, for a report line
proc register_names {pins count} {
  set names {}
  foreach pin $pins {
    if {[is_data_pin $pin]} {
      lappend names [get_full_name [$pin instance]]
      if {[llength $names] == $count} {
        break
      }
    }
  }
  return [join $names ", "]
}

proc port_base {name} {
  regsub {\[[0-9]+\]$} $name {} name
  return $name
}

set fanout_limit 16

# ROW PORTS
# In the row's own run: every input bit must reach the data pin of exactly one
# register, straight or through gates (a select) that reach no other end
# point, or be unread. Outputs are listed by their source, which should be a
# register.
if {[info exists ::env(STA_ROW_PORTS)]} {
  set skip {clk_i rst_ni}
  set bases {}
  set input_registers [dict create]
  set directions [dict create]
  set counts [dict create]
  set failing {}
  foreach port [all_inputs] {
    set name [get_full_name $port]
    set base [port_base $name]
    if {$base in $skip} {
      continue
    }
    if {![dict exists $directions $base]} {
      lappend bases $base
      dict set directions $base in
    }
    net_loads [get_nets -of_objects $port] pins ports
    set count [expr {[llength $pins] + [llength $ports]}]
    set ends {}
    foreach end [get_fanout -from $port -endpoints_only -flat] {
      if {[get_property $end is_port] && [get_full_name $end] eq $name} {
        continue
      }
      lappend ends $end
    }
    set kind other
    if {$count == 0} {
      set kind unread
    } elseif {[llength $ends] == 1 && ![get_property [lindex $ends 0] is_port] &&
              [is_data_pin [lindex $ends 0]]} {
      set kind [expr {$count == 1 && [is_data_pin [lindex $pins 0]] ? "register" : "gate"}]
      dict set input_registers [get_full_name [[lindex $ends 0] instance]] [[lindex $ends 0] instance]
    }
    dict incr counts "$base $kind"
    dict incr counts "in $kind"
    if {$kind eq "other"} {
      set words [load_kinds $pins -]
      if {[llength $ports] > 0} {
        lappend words "output ports [llength $ports]"
      }
      lappend failing "$name: $count loads ($words), [llength $ends] end points"
    }
  }
  foreach port [all_outputs] {
    set name [get_full_name $port]
    set base [port_base $name]
    if {![dict exists $directions $base]} {
      lappend bases $base
      dict set directions $base out
    }
    set source [net_source [get_nets -of_objects $port] -]
    set kind [expr {[lindex $source 0] eq "register" ? "register" : "other"}]
    dict incr counts "$base $kind"
    dict incr counts "out $kind"
    if {$kind eq "other"} {
      lappend failing "$name: from [lindex $source 0] [lindex $source 1]"
    }
  }

  proc count_of {counts key} {
    return [expr {[dict exists $counts $key] ? [dict get $counts $key] : 0}]
  }
  set channel [open $outdir/row_ports.txt w]
  set columns "%-20s %-4s %6s %9s %5s %7s %6s"
  puts $channel [format $columns port dir bits register gate unread other]
  foreach base $bases {
    set row {}
    foreach kind {register gate unread other} {
      lappend row [count_of $counts "$base $kind"]
    }
    puts $channel [format $columns $base [dict get $directions $base] \
      [tcl::mathop::+ {*}$row] {*}$row]
  }
  puts $channel ""
  puts $channel "row inputs: [count_of $counts {in register}] bits straight into one register,\
[count_of $counts {in gate}] into one register through gates, [count_of $counts {in unread}] unread,\
[count_of $counts {in other}] other"
  puts $channel "row outputs: [count_of $counts {out register}] bits from a register,\
[count_of $counts {out other}] other"

  foreach line [lrange $failing 0 49] {
    puts $channel "  $line"
  }
  if {[llength $failing] > 50} {
    puts $channel "  and [expr {[llength $failing] - 50}] more"
  }
  # Loads of the input registers inside the row, listed but not held to a limit
  set loads_of_inputs {}
  dict for {name cell} $input_registers {
    register_loads $cell pins ports
    lappend loads_of_inputs [list [expr {[llength $pins] + [llength $ports]}] $name]
  }
  set loads_of_inputs [lsort -integer -decreasing -index 0 $loads_of_inputs]
  set over 0
  foreach entry $loads_of_inputs {
    if {[lindex $entry 0] > $fanout_limit} {
      incr over
    }
  }
  puts $channel "input registers: [llength $loads_of_inputs], worst fan-out\
[expr {[llength $loads_of_inputs] > 0 ? [lindex $loads_of_inputs 0 0] : 0}],\
$over over $fanout_limit (listed, not checked)"
  foreach entry [lrange $loads_of_inputs 0 9] {
    puts $channel [format "  %6d %s" {*}$entry]
  }

  set in_bits [expr {[count_of $counts {in register}] + [count_of $counts {in gate}]}]
  set pass [expr {$in_bits > 0 && [count_of $counts {in other}] == 0}]
  puts $channel "result [expr {$pass ? "pass" : "fail"}]"
  close $channel
}

# ROW BOUNDARY
# Paths into and out of the rows, where the block holds them as cells of a
# timing model, and the nets at the row pins with their sources and loads
if {[info exists ::env(STA_ROWS)]} {
  set row_ref $::env(STA_ROWS)
  set rows [get_cells -quiet -filter "ref_name =~ $row_ref" *]
  set channel [open $outdir/rows.txt w]
  if {[llength $rows] == 0} {
    puts $channel "no cell of $row_ref"
  } else {
    puts $channel "rows [llength $rows]"
    foreach {name direction corner min_max} {
      into_setup -to slow max out_setup -from slow max into_hold -to fast min out_hold -from fast min
    } {
      set ends [find_timing_paths $direction $rows -path_delay $min_max -corner $corner \
        -group_path_count 1]
      if {[llength $ends] == 0} {
        puts $channel "$name none"
        continue
      }
      set end [lindex $ends 0]
      set pins [[$end path] pins]
      # The row's data pin on the path: the last input, or the first output
      set pin ""
      foreach path_pin [expr {$direction eq "-to" ? [lreverse $pins] : $pins}] {
        if {[get_property $path_pin is_port] ||
            ![string match $row_ref [get_property [$path_pin instance] ref_name]]} {
          continue
        }
        set wanted [expr {$direction eq "-to" ? "input" : "output"}]
        if {[get_property $path_pin direction] eq $wanted && ![get_property $path_pin is_clock]} {
          set pin $path_pin
          break
        }
      }
      if {$pin eq ""} {
        puts $channel "$name none, no row pin on the path"
        continue
      }
      source_loads [get_nets -of_objects $pin] loads load_ports
      puts $channel [format "%s %.1f ps, fan-out %d at %s" $name \
        [sta::time_sta_ui [$end slack]] [expr {[llength $loads] + [llength $load_ports]}] \
        [get_full_name $pin]]
      report_checks $direction $rows -path_delay $min_max -corner $corner -group_path_count 5 \
        > $outdir/rows_$name.txt
    }

    # Nets into the rows, each once, by source
    set nets [dict create]
    foreach row $rows {
      foreach pin [get_pins -of_objects $row -filter "direction==input"] {
        if {[get_property $pin is_clock] || [get_property $pin lib_pin_name] eq "rst_ni"} {
          continue
        }
        set net [get_nets -quiet -of_objects $pin]
        if {$net ne ""} {
          dict set nets [get_full_name $net] $net
        }
      }
    }
    # Constants are left out of the worst fan-out, since no path starts there
    set sources [dict create]
    set worst 0
    set worst_line ""
    dict for {name net} $nets {
      set source [net_source $net $row_ref]
      dict incr sources [lindex $source 0]
      if {[lindex $source 0] eq "constant"} {
        continue
      }
      source_loads $net loads load_ports
      set count [expr {[llength $loads] + [llength $load_ports]}]
      if {$count > $worst} {
        set worst $count
        set worst_line "$name from [lindex $source 0] [lindex $source 1] ([load_kinds $loads $row_ref])"
      }
    }
    set words {}
    dict for {kind count} $sources {
      lappend words "$kind $count"
    }
    puts $channel "nets into rows [dict size $nets], by source: [join $words {, }]"
    puts $channel "nets into rows but constants, worst fan-out $worst: $worst_line"
  }
  close $channel
}

# SHELL FAN-OUT
# Registers of the array outside the rows and the loads behind each. The
# distribution tree is held to 16 loads: the registers that drive row pins,
# and those that feed them, back to the depth of STA_SHELL_LEVELS (the
# broadcast stage). Registers that match STA_SHELL_APART (the setup's
# arithmetic) and the others of the shell are listed with their fan-outs but
# not held to the limit.
if {[info exists ::env(STA_SHELL)]} {
  set prefix $::env(STA_SHELL)
  set row_ref [expr {[info exists ::env(STA_ROWS)] ? $::env(STA_ROWS) : "-"}]
  set apart_patterns [expr {[info exists ::env(STA_SHELL_APART)] ? $::env(STA_SHELL_APART) : {}}]
  set levels [expr {[info exists ::env(STA_SHELL_LEVELS)] ? $::env(STA_SHELL_LEVELS) : 2}]

  # Fan-out of every register, and those that drive a row pin
  set fanouts [dict create]
  set cells [dict create]
  set tree {}
  foreach cell [get_cells -quiet $prefix*] {
    if {![is_register $cell]} {
      continue
    }
    set name [get_full_name $cell]
    register_loads $cell pins ports
    dict set fanouts $name [expr {[llength $pins] + [llength $ports]}]
    dict set cells $name $cell
    foreach pin $pins {
      if {[string match $row_ref [get_property [$pin instance] ref_name]]} {
        lappend tree $name
        break
      }
    }
  }

  # Registers of the shell behind the data pins of the tree, level by level
  set in_tree [dict create]
  foreach name $tree {
    dict set in_tree $name 1
  }
  set level_names $tree
  for {set level 2} {$level <= $levels && [llength $level_names] > 0} {incr level} {
    set data_pins {}
    foreach name $level_names {
      lappend data_pins {*}[get_pins -of_objects [dict get $cells $name] -filter "lib_pin_name==D"]
    }
    set level_names {}
    foreach start [get_fanin -to $data_pins -startpoints_only -flat] {
      if {[get_property $start is_port]} {
        continue
      }
      set name [get_full_name [$start instance]]
      if {[dict exists $fanouts $name] && ![dict exists $in_tree $name]} {
        dict set in_tree $name $level
        lappend level_names $name
      }
    }
  }

  set groups [dict create tree {} apart {} other {}]
  dict for {name count} $fanouts {
    set group other
    if {[dict exists $in_tree $name]} {
      set group tree
    } else {
      foreach pattern $apart_patterns {
        if {[string match $pattern $name]} {
          set group apart
          break
        }
      }
    }
    dict lappend groups $group [list $count $name]
  }

  # Nets into the data pins of the tree, whatever drives them: these carry the
  # central broadcast into the rows' first copies
  set inputs [dict create]
  dict for {name level} $in_tree {
    foreach pin [get_pins -of_objects [dict get $cells $name] -filter "lib_pin_name==D"] {
      set net [get_nets -quiet -of_objects $pin]
      if {$net eq ""} {
        continue
      }
      set source [net_source $net $row_ref]
      if {[lindex $source 0] eq "constant" || [dict exists $inputs [lindex $source 1]]} {
        continue
      }
      source_loads $net pins ports
      dict set inputs [lindex $source 1] [list [expr {[llength $pins] + [llength $ports]}] \
        [lindex $source 0] $net]
    }
  }
  set input_entries {}
  dict for {source entry} $inputs {
    lappend input_entries [list [lindex $entry 0] $source {*}[lrange $entry 1 end]]
  }
  set input_entries [lsort -integer -decreasing -index 0 $input_entries]

  set channel [open $outdir/shell_fanout.txt w]
  set over_inputs 0
  foreach entry $input_entries {
    if {[lindex $entry 0] > $fanout_limit} {
      incr over_inputs
    }
  }
  set worst [expr {[llength $input_entries] > 0 ? [lindex $input_entries 0 0] : 0}]
  puts $channel "nets into the distribution tree, limit $fanout_limit: [llength $input_entries],\
worst fan-out $worst, $over_inputs over $fanout_limit"
  foreach entry [lrange $input_entries 0 19] {
    lassign $entry count source kind net
    source_loads $net pins ports
    puts $channel [format "  %6d from %s %s (%s; %s)" $count $kind $source \
      [load_kinds $pins $row_ref] [register_names $pins 2]]
  }

  set over_tree 0
  foreach {group title} [list \
      tree "of the distribution tree ($levels levels back from the rows), limit $fanout_limit" \
      apart "of the setup's arithmetic and its operand k_sigma_q, not held to the limit" \
      other "of the shell's control and output, not held to the limit"] {
    set entries [lsort -integer -decreasing -index 0 [dict get $groups $group]]
    set over 0
    foreach entry $entries {
      if {[lindex $entry 0] > $fanout_limit} {
        incr over
      }
    }
    if {$group eq "tree"} {
      set over_tree $over
    }
    set worst [expr {[llength $entries] > 0 ? [lindex $entries 0 0] : 0}]
    puts $channel "registers $title: [llength $entries], worst fan-out $worst, $over over $fanout_limit"
    foreach entry [lrange $entries 0 19] {
      lassign $entry count name
      register_loads [dict get $cells $name] pins ports
      puts $channel [format "  %6d %s (%s)" $count $name [load_kinds $pins $row_ref]]
    }
  }
  if {[llength [dict get $groups tree]] == 0} {
    puts $channel "result fail, no register of $prefix drives a pin of $row_ref"
  } else {
    puts $channel "result [expr {$over_tree == 0 && $over_inputs == 0 ? "pass" : "fail"}]"
  }
  close $channel
}

# JOB PORTS
# Each job bit leaves the control unit's job register and must enter every
# unit that reads it at the data pin of one register. Combinational cells of
# the flat netlist carry no unit name, so a load that is not a register is
# counted as logic without its unit. The hold gate of the source register's
# own enable is not a load of the port.
# A gate whose output reaches nothing but the data pin of the register
# itself: the hold of a register with an enable
proc holds_register {pin register} {
  set outs [get_pins -of_objects [$pin instance] -filter "direction==output"]
  if {[llength $outs] != 1} {
    return 0
  }
  net_loads [get_nets -of_objects $outs] pins ports
  return [expr {[llength $pins] == 1 && [llength $ports] == 0 && [is_data_pin [lindex $pins 0]] &&
    [get_full_name [[lindex $pins 0] instance]] eq [get_full_name $register]}]
}

if {[info exists ::env(STA_JOB_SOURCE)]} {
  set units [expr {[info exists ::env(STA_JOB_UNITS)] ? $::env(STA_JOB_UNITS) : {}}]
  set per_unit [dict create]
  foreach unit $units {
    dict set per_unit $unit [dict create one 0 more 0]
  }
  set source_bits 0
  set logic {}
  set doubled {}
  foreach cell [get_cells -quiet $::env(STA_JOB_SOURCE)*] {
    if {![is_register $cell]} {
      continue
    }
    incr source_bits
    set bit [get_full_name $cell]
    set registers [dict create]
    foreach out [get_pins -of_objects $cell -filter "direction==output"] {
      set net [get_nets -quiet -of_objects $out]
      if {$net eq ""} {
        continue
      }
      net_loads $net loads load_ports
      foreach pin $loads {
        if {[is_data_pin $pin]} {
          set unit [lindex [split [get_full_name [$pin instance]] .] 0]
          dict lappend registers $unit [get_full_name [$pin instance]]
        } elseif {[holds_register $pin $cell]} {
          continue
        } else {
          lappend logic "$bit -> [get_full_name $pin] ([get_property [$pin instance] ref_name])"
        }
      }
      foreach port $load_ports {
        lappend logic "$bit -> port [get_full_name $port]"
      }
    }
    dict for {unit names} $registers {
      if {![dict exists $per_unit $unit]} {
        dict set per_unit $unit [dict create one 0 more 0]
      }
      if {[llength $names] == 1} {
        dict set per_unit $unit one [expr {[dict get $per_unit $unit one] + 1}]
      } else {
        dict set per_unit $unit more [expr {[dict get $per_unit $unit more] + 1}]
        lappend doubled "$bit -> [join $names {, }]"
      }
    }
  }

  set channel [open $outdir/job_ports.txt w]
  puts $channel "source bits $source_bits ($::env(STA_JOB_SOURCE)*)"
  puts $channel [format "%-16s %10s %14s" unit one_register more_registers]
  dict for {unit counts} $per_unit {
    puts $channel [format "%-16s %10d %14d" $unit [dict get $counts one] [dict get $counts more]]
  }
  puts $channel "loads other than one register of a unit: [llength $logic] logic, [llength $doubled] bits\
with two or more registers in one unit"
  foreach line [lrange [concat $logic $doubled] 0 49] {
    puts $channel "  $line"
  }
  set result [expr {$source_bits > 0 && [llength $logic] == 0 && [llength $doubled] == 0}]
  puts $channel "result [expr {$result ? "pass" : "fail"}]"
  close $channel
}

# Setup is worst at the slow corner and hold at the fast one
report_worst_slack -max > $outdir/sta_summary.txt
report_worst_slack -min >> $outdir/sta_summary.txt
report_tns -max >> $outdir/sta_summary.txt
report_tns -min >> $outdir/sta_summary.txt
