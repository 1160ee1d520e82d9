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
# report_worst_slack has no corner option in this version, so each corner's worst slack is
# read from its scene, in seconds, and written in picoseconds
foreach {corner path} {WC max BC min BC max WC min} {
  set worst [sta::worst_slack_scene [sta::find_scene $corner] $path]
  set out [open $summary a]
  puts $out "corner $corner $path"
  puts $out [format "worst slack %s %.1f" $path [expr {$worst * 1e12}]]
  close $out
}
report_checks -path_delay max -corner WC -format full_clock_expanded > $::env(REPORTS_DIR)/dfh_setup_wc.rpt
report_checks -path_delay min -corner BC -format full_clock_expanded > $::env(REPORTS_DIR)/dfh_hold_bc.rpt
