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
    {job_i in u_ctrl.u_seq.job_q* u_mem_port.}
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

# LANE BOUNDARY
# Paths into and out of the lanes, where the block holds them as cells of a
# timing model. The inputs that every lane shares reach 256 pins through one
# driver here, which layout splits into a buffer tree.
if {[info exists ::env(STA_LANES)]} {
  set lanes [get_cells -quiet $::env(STA_LANES)]
  set channel [open $outdir/lanes.txt w]
  if {[llength $lanes] == 0} {
    puts $channel "no cell fits $::env(STA_LANES)"
  } else {
    puts $channel "lanes [llength $lanes]"
    foreach {name direction corner min_max} {
      into_setup -to slow max out_setup -from slow max into_hold -to fast min out_hold -from fast min
    } {
      set ends [find_timing_paths $direction $lanes -path_delay $min_max -corner $corner \
        -group_path_count 1]
      if {[llength $ends] == 0} {
        puts $channel "$name none"
        continue
      }
      set end [lindex $ends 0]
      set pins [[$end path] pins]
      # The net at the lane pin: driven by the pin before the end, or by the lane's output
      set pin [expr {$direction eq "-to" ? [lindex $pins 1] : [lindex [lreverse $pins] 2]}]
      set fanout [expr {[llength [get_pins -of_objects [get_nets -of_objects $pin]]] - 1}]
      puts $channel [format "%s %.1f ps, fan-out %d at %s" $name \
        [sta::time_sta_ui [$end slack]] $fanout [get_full_name $pin]]
      report_checks $direction $lanes -path_delay $min_max -corner $corner -group_path_count 5 \
        > $outdir/lanes_$name.txt
    }
  }
  close $channel
}

# Setup is worst at the slow corner and hold at the fast one
report_worst_slack -max > $outdir/sta_summary.txt
report_worst_slack -min >> $outdir/sta_summary.txt
report_tns -max >> $outdir/sta_summary.txt
report_tns -min >> $outdir/sta_summary.txt
