lassign $argv top filelist sdc outdir threads
set parameters [lrange $argv 5 end]

# FILE LIST
# read_rtl takes no file lists, so +incdir+, +define+, -f and -F are read here.
proc read_file_list {path files_var includes_var defines_var} {
  upvar $files_var files $includes_var includes $defines_var defines
  set base [file dirname $path]
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    set words [regexp -all -inline {\S+} $line]
    for {set i 0} {$i < [llength $words]} {incr i} {
      set word [lindex $words $i]
      if {[string match "+incdir+*" $word]} {
        foreach dir [lrange [split $word +] 2 end] {
          if {$dir ne ""} { lappend includes [file join $base $dir] }
        }
      } elseif {[string match "+define+*" $word]} {
        foreach define [lrange [split $word +] 2 end] {
          if {$define ne ""} { lappend defines $define }
        }
      } elseif {$word eq "-F"} {
        incr i
        read_file_list [file join $base [lindex $words $i]] files includes defines
      } elseif {$word eq "-f"} {
        incr i
        read_file_list [lindex $words $i] files includes defines
      } else {
        lappend files [file join $base $word]
      }
    }
  }
}

set files {}
set includes {}
set defines {}
read_file_list $filelist files includes defines

# LIBRARIES OF THE SLOW CORNER
foreach lib $env(SYN_LIBS) {
  read_liberty $lib
}
foreach lef $env(SYN_LEFS) {
  read_lef $lef
}
set_dont_use $env(SYN_DONT_USE)

# SETTINGS
set_thread_count $threads
set_design_rules -same_polarity
if {[info exists env(SYN_MEMORY_MAX_BITS)] && $env(SYN_MEMORY_MAX_BITS) ne ""} {
  set_memory_limit $env(SYN_MEMORY_MAX_BITS)
}

# Equal registers stay apart where the caller asks, for copies made on purpose
if {[info exists env(SYN_KEEP_REGISTERS)] && $env(SYN_KEEP_REGISTERS) eq "1"} {
  set_keep_registers
}

set options [list -top $top]
foreach dir $includes {
  lappend options -include $dir
}
foreach define $defines {
  lappend options -define $define
}
foreach parameter $parameters {
  lappend options -parameter $parameter
}

# Wrappers of RAMs that become macros stay black boxes, named by their sizes
foreach module $env(SYN_BLACKBOXES) {
  lappend options -blackbox $module
}
if {[llength $env(SYN_BLACKBOXES)] > 0} {
  lappend options -boxes_by_parameters
}
read_rtl {*}$options {*}$files

read_sdc $sdc

# Synthesis aims at a share of the period, because it trades all spare time
# for area and its estimate then lands within tens of picoseconds of the clock.
# The estimate of FLOW-040 is still taken at the full period of the SDC.
if {[info exists env(SYN_AIM)] && $env(SYN_AIM) ne ""} {
  set_layout_estimate -figures [list aim $env(SYN_AIM)]
}

# Stages guide the equivalence check of the netlist and leave it unchanged
if {[info exists env(SYN_STAGES)] && $env(SYN_STAGES) ne ""} {
  synthesize -stages $env(SYN_STAGES)
} else {
  synthesize
}

# REPORTS
file mkdir $outdir
report_results > $outdir/results.txt
report_estimate -path_count 4 > $outdir/estimate.txt
report_checks -path_count 10 > $outdir/paths.txt
report_checks -path_count 50 -format end > $outdir/ends.txt
report_checks -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -path_count 10 > $outdir/paths_reg.txt
report_cell_usage > $outdir/cells.txt
report_design_area > $outdir/area.txt
report_memories > $outdir/memories.txt
report_check_types > $outdir/design_rules.txt

# Loops named by the caller, each as NAME=FROM_CELLS:TO_CELLS
set channel [open $outdir/loops.txt w]
close $channel
if {[info exists env(SYN_LOOPS)]} {
  foreach loop $env(SYN_LOOPS) {
    lassign [split $loop =:] name from to
    set channel [open $outdir/loops.txt a]
    puts $channel "Loop $name: from $from to $to"
    close $channel
    report_checks -from [get_cells $from] -to [get_cells $to] -path_count 1 >> $outdir/loops.txt
  }
}

write_netlist $outdir/netlist.v
