foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SYNTH_OUT)/dfh_top.v
link_design dfh_top
read_sdc $::env(SYNTH_SDC)

report_checks -path_delay max -group_path_count 10 -fields {slew cap fanout} -digits 1 > $::env(SYNTH_OUT)/timing_max.rpt
report_checks -path_delay min -group_path_count 5 -digits 1 > $::env(SYNTH_OUT)/timing_min.rpt
report_tns > $::env(SYNTH_OUT)/tns.rpt
report_wns
report_tns
report_worst_slack -max
exit
