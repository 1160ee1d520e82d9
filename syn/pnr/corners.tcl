source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
set summary $::env(REPORTS_DIR)/dfh_corners.txt
if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
  exec echo "parasitics spef" > $summary
} else {
  estimate_parasitics -global_routing
  exec echo "parasitics global_route" > $summary
}

# setup at the slow corner and hold at the fast one, after routing
foreach {corner path} {WC max BC min BC max WC min} {
  exec echo "corner $corner $path" >> $summary
  report_worst_slack -$path -corner $corner -digits 1 >> $summary
}
report_checks -path_delay max -corner WC -format full_clock_expanded > $::env(REPORTS_DIR)/dfh_setup_wc.rpt
report_checks -path_delay min -corner BC -format full_clock_expanded > $::env(REPORTS_DIR)/dfh_hold_bc.rpt
