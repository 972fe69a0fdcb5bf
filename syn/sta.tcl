# The reset tree is built in layout, so recovery and removal wait for it
set sta_recovery_removal_checks_enabled 0

define_corners slow fast
foreach lib $env(STA_SLOW_LIBS) {
  read_liberty -corner slow $lib
}
foreach lib $env(STA_FAST_LIBS) {
  read_liberty -corner fast $lib
}
read_verilog $env(STA_NETLIST)
link_design $env(STA_TOP)
read_sdc $env(STA_SDC)

set outdir $env(STA_OUTDIR)
report_checks -corner slow -path_delay max -group_path_count 5 > $outdir/sta_setup_slow.txt
report_checks -corner fast -path_delay min -group_path_count 5 > $outdir/sta_hold_fast.txt

# Setup is worst at the slow corner and hold at the fast one
report_worst_slack -max > $outdir/sta_summary.txt
report_worst_slack -min >> $outdir/sta_summary.txt
report_tns -max >> $outdir/sta_summary.txt
report_tns -min >> $outdir/sta_summary.txt

