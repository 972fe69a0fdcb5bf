# ASAP7 library time unit is the picosecond
set clock_period 2080
set io_max 600
set io_min 50

create_clock -name clk -period $clock_period [get_ports clk_i]
# Hold takes less uncertainty than setup because the routed clock tree is timed
# as built. At 50 ps every register that holds its value through an enable
# failed hold at the fast corner, and repair ran out of buffers.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORT DELAYS AT THE UNIT'S OWN CLOCK TREE
# The port delays count from the ideal clock edge, while in the block the
# register on the far side of a unit port sits behind the same clock tree as
# the unit's own registers. A layout run that sets IO_TREE_REFERENCE (see
# syn/config.mk) counts them from the clock pin of one of its own registers,
# the first by name, so that once the tree is built every port sees the
# tree's latency at that pin, at each corner. Before the tree, clocks are
# ideal and the delays are the same. Synthesis and netlist timing never set
# it, and their port delays take no reference.
set port_reference {}
if {[info exists ::env(IO_TREE_REFERENCE)] && $::env(IO_TREE_REFERENCE) == 1} {
  set tree_register ""
  foreach cell [all_registers -edge_triggered -cells] {
    if {[string match DFF* [get_property $cell ref_name]]} {
      set name [get_full_name $cell]
      if {$tree_register eq "" || [string compare $name $tree_register] < 0} {
        set tree_register $name
      }
    }
  }
  if {$tree_register eq ""} {
    error "IO_TREE_REFERENCE: no register to refer the port delays to"
  }
  set tree_pin [get_pins -of_objects [get_cells $tree_register] \
    -filter "direction==input && is_clock==1"]
  if {[llength $tree_pin] != 1} {
    error "IO_TREE_REFERENCE: $tree_register has no single clock pin"
  }
  puts "port delays refer to the clock at [get_full_name $tree_pin]"
  set port_reference [list -reference_pin $tree_pin]
}

# A list rather than a collection, so that synthesis and layout read the same line
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -clock clk -max $io_max {*}$port_reference $data_inputs
set_input_delay -clock clk -min $io_min {*}$port_reference $data_inputs
set_output_delay -clock clk -max $io_max {*}$port_reference [all_outputs]
set_output_delay -clock clk -min $io_min {*}$port_reference [all_outputs]

# REGISTERED UNIT PORTS
# A unit run stands for one unit inside the block. Where the block connects a
# unit input straight to the output of a register in the neighbouring unit,
# or a unit output straight to the D input of one (its own load enable
# allowed), the port takes that register's clock-to-output or setup time and
# the buffer tree across the block (reg_max) in place of the 600 ps budget,
# which assumes logic on both sides. The minimum delay stays at 50 ps. Each
# pattern below was checked against the RTL of the driving or capturing unit.
# make synth-top_shell times the same paths between the units.
set reg_max 250

# Inputs and their source registers in the block
#   job_i                   job_q of the control unit, which every unit loads
#                           straight into a job register of its own
#   job_flush_i             flush_q of the control unit's sequencer
#   rd_weight_i wr_weight_i weight registers of the control unit
#   term_seq_i              tile register cur_tile_q of the blend array
#   rd_req_valid_i rd_req_i req_valid_q and req_q of fetch (client 0) and
#                           the sorter (client 2), bits of those clients only
set registered_inputs {job_i* job_flush_i rd_weight_i* wr_weight_i* term_seq_i*}
set rd_req_width 49
foreach client {0 2} {
  lappend registered_inputs "rd_req_valid_i\[$client\]"
  for {set bit 0} {$bit < $rd_req_width} {incr bit} {
    lappend registered_inputs "rd_req_i\[[expr {$client * $rd_req_width + $bit}]\]"
  }
}

# Outputs and their capture registers in the block
#   job_o                   job registers at the ports of the units
#   perf_gather_o           event register of the performance counters
#   mem_err_client_o, mem_err_write_o, mem_err_addr_o
#                           error capture registers of the control unit
#   rd_beat_o               beat registers beat0_q and raw_q of fetch, the
#                           data bits of client 0 only
set registered_outputs {job_o* perf_gather_o mem_err_client_o* mem_err_write_o mem_err_addr_o*}
set rd_beat_width 514
for {set bit 2} {$bit < $rd_beat_width} {incr bit} {
  lappend registered_outputs "rd_beat_o\[$bit\]"
}

foreach pattern $registered_inputs {
  set ports [get_ports -quiet $pattern]
  if {[llength $ports] > 0} {
    set_input_delay -clock clk -max $reg_max {*}$port_reference $ports
  }
}
foreach pattern $registered_outputs {
  set ports [get_ports -quiet $pattern]
  if {[llength $ports] > 0} {
    set_output_delay -clock clk -max $reg_max {*}$port_reference $ports
  }
}

# LANE ROW IN THE ARRAY
# In the array a row's shell inputs come from the feeds' registers beside the
# stack and its done flags go through the controller's AND to a register
# across the stack, so the row run that sets ROW_PORTS_NEAR (syn/config.mk)
# keeps the registers behind these ports within reg_max of the pins and
# leaves the rest of the clock to the array. The drain chain between
# neighbouring rows keeps the default budget.
if {[info exists ::env(ROW_PORTS_NEAR)] && $::env(ROW_PORTS_NEAR) == 1} {
  set near_max [expr {$clock_period - $reg_max}]
  set chain_ports [get_ports -quiet {trans_chain_* sum_chain_*}]
  set near_inputs [delete_from_list $data_inputs $chain_ports]
  set near_outputs [get_ports -quiet {done_o done_seq_o*}]
  if {[llength $near_inputs] == 0 || [llength $near_outputs] == 0} {
    error "ROW_PORTS_NEAR: the run has no row ports"
  }
  set_input_delay -clock clk -max $near_max {*}$port_reference $near_inputs
  set_output_delay -clock clk -max $near_max {*}$port_reference $near_outputs
}

# RESET
# In the block rst_ni reaches only the asynchronous pins of the reset
# synchronizer, so it is cut from timing there. In a unit run rst_ni stands
# for the synchronizer's output register, which drives the asynchronous reset
# pin of every control register. Layout runs (UNIT_RESET_TIMED, set in
# syn/config.mk) time it as a registered input, so that recovery and removal
# are checked at each of those pins at both corners. Synthesis and netlist
# timing keep it cut, because its net gets its buffer tree only in layout.
set reset_port [get_ports rst_ni]
if {[info exists ::env(UNIT_RESET_TIMED)] && $::env(UNIT_RESET_TIMED) == 1} {
  set reset_max $reg_max
  # A row's reset comes through the array's own reset tree, so the row run
  # leaves half the period to the array for reaching the row's pin
  if {[info exists ::env(ROW_PORTS_NEAR)] && $::env(ROW_PORTS_NEAR) == 1} {
    set reset_max [expr {$clock_period / 2}]
  }
  set_input_delay -clock clk -max $reset_max {*}$port_reference $reset_port
  set_input_delay -clock clk -min $io_min {*}$port_reference $reset_port
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_port
} else {
  set_input_delay -clock clk -max $io_max $reset_port
  set_input_delay -clock clk -min $io_min $reset_port
  set_false_path -from $reset_port
}

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
