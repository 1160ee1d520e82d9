read_lef $::env(PLATFORM)/lef/asap7_tech_1x_201209.lef
read_lef $::env(PLATFORM)/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
# ram macros, so that their read and write paths are timed
foreach view [glob -nocomplain $::env(SYNTH_OUT)/macros/*.lib] {
  read_lef [file rootname $view].lef
  read_liberty $view
}
set top $::env(SYNTH_TOP)
read_verilog $::env(SYNTH_OUT)/$top.v
link_design $top
read_sdc $::env(SYNTH_SDC)
set out $::env(SYNTH_OUT)
set units {u_rx u_lkp u_hdr u_seq u_gap u_buf u_rcv u_out u_dma u_csr u_pmu}

# flops keep their rtl name only on the q net, so map cells to it before buffering
set register_name [dict create]
foreach cell [all_registers -cells] {
  foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
    dict set register_name [get_full_name $cell] [get_full_name [get_nets -of_objects $pin]]
  }
}
puts "[dict size $register_name] flops mapped"

set map [open $out/registers.map w]
dict for {cell name} $register_name {
  puts $map "$cell $name"
}
close $map

puts "before repair_design:"
report_wns
report_tns

# no placement and no wire-load model in the asap7 libraries, so wires are zero
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_max_fanout 32 [current_design]
repair_design -pre_placement
report_design_area

# worst slack per unit, grouped by the rtl name of the capturing flop or by the macro instance
set macro_cells [get_cells -hierarchical -quiet -filter "ref_name =~ fake*_dfh_*"]
puts "[llength $macro_cells] ram macros timed"
foreach cell $macro_cells {
  dict set register_name [get_full_name $cell] [string map {/ .} [get_full_name $cell]]
}
set worst [dict create]
set worst_pin [dict create]
foreach cell [concat [all_registers -cells] $macro_cells] {
  set name [dict get $register_name [get_full_name $cell]]
  set unit top
  foreach part [lrange [split $name .] 0 1] {
    regsub {\[.*} $part {} part
    if {[lsearch -exact $units $part] >= 0} {
      set unit $part
    }
  }
  foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
    # a clock pin behind a clock gate carries the gate's slack, not a data path
    if {[get_property $pin lib_pin_name] in {CLK i_clk}} {
      continue
    }
    set slack [get_property $pin slack_max]
    if {$slack eq "" || $slack eq "INF"} {
      continue
    }
    if {![dict exists $worst $unit] || $slack < [dict get $worst $unit]} {
      dict set worst $unit $slack
      dict set worst_pin $unit $pin
    }
  }
}
# cells per unit, by the first rtl name of each instance
set cells [dict create]
foreach cell [get_cells -hierarchical *] {
  set unit top
  foreach part [lrange [split [get_full_name $cell] ./] 0 1] {
    regsub {\[.*} $part {} part
    if {[lsearch -exact $units $part] >= 0} {
      set unit $part
    }
  }
  dict incr cells $unit
}

set report [open $out/unit_slack.rpt w]
puts $report [format "%-6s %8s %8s" unit slack cells]
foreach unit [concat $units top] {
  if {[dict exists $worst $unit] || [dict exists $cells $unit]} {
    set slack [expr {[dict exists $worst $unit] ? [format "%8.1f" [dict get $worst $unit]] : "-"}]
    set count [expr {[dict exists $cells $unit] ? [dict get $cells $unit] : 0}]
    puts $report [format "%-6s %8s %8d" $unit $slack $count]
  }
}
close $report

# ram paths, into the macro pins and out of the read data
set ram_report [open $out/ram_slack.rpt w]
if {[llength $macro_cells] > 0} {
  set into INF
  foreach pin [get_pins -of_objects $macro_cells -filter "direction == input"] {
    if {[get_property $pin lib_pin_name] eq "i_clk"} {
      continue
    }
    set slack [get_property $pin slack_max]
    if {$slack ne "" && $slack ne "INF" && ($into eq "INF" || $slack < $into)} {
      set into $slack
    }
  }
  set from INF
  foreach path [find_timing_paths -from $macro_cells -path_delay max -group_path_count 1] {
    set from [get_property $path slack]
  }
  puts $ram_report "ram macros [llength $macro_cells] worst slack into [format %.1f $into] out of [format %.1f $from]"
  report_checks -path_delay max -from $macro_cells -fields {slew cap fanout} -digits 1 >> $out/timing_max.rpt
} else {
  puts $ram_report "ram macros 0"
}
close $ram_report
puts [exec cat $out/ram_slack.rpt]

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -fields {slew cap fanout} -digits 1 > $out/timing_max.rpt
foreach unit $units {
  if {[dict exists $worst_pin $unit]} {
    report_checks -path_delay max -to [dict get $worst_pin $unit] -fields {slew cap fanout} -digits 1 >> $out/timing_max.rpt
  }
}
report_tns > $out/tns.rpt
report_wns
report_tns
puts [exec cat $out/unit_slack.rpt]
exit
