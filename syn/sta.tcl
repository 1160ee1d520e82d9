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
set out $::env(SYNTH_OUT)
set by_unit [expr {$::env(SYNTH_GROUP) eq "unit"}]
set units {u_rx u_lkp u_hdr u_seq u_gap u_buf u_rcv u_out u_dma u_csr u_pmu}
read_verilog $out/$top.v
link_design $top
read_sdc $::env(SYNTH_SDC)

proc fail {message} {
  puts "error: $message"
  exit 1
}

# The enable latch of a clock gate is not checked itself. Its setup and hold arcs are disabled and
# its borrow limit is lifted, so the enable arrival passes through D to Q unclipped and meets the
# gating check of the AND against the rising edge that the gate lets through. The AND then sees
# the later of the latch opening and the enable, and no latch D pin reports the 0.0 ps of borrowing.
set half_period [expr {[get_property [get_clocks core_clock] period] / 2}]
set latches [all_registers -level_sensitive -cells]
if {[llength $latches] > 0} {
  set_disable_timing -from CLK -to D $latches
  set_max_time_borrow [expr {20 * $half_period}] $latches
}
puts "[llength $latches] clock gate latches timed through to their gating checks"

# test mode held at 0
if {[llength [get_ports -quiet i_test_mode]] > 0} {
  if {[llength [find_timing_paths -from [get_ports i_test_mode] -path_delay max]] > 0} {
    fail "a path from i_test_mode is still timed"
  }
  puts "case analysis: no timed path from i_test_mode"
}

# flops keep their rtl name only on the q net, so map cells to it before buffering
set register_name [dict create]
foreach cell [all_registers -cells] {
  foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
    dict set register_name [get_full_name $cell] [get_full_name [get_nets -of_objects $pin]]
  }
}
set macro_cells [get_cells -hierarchical -quiet -filter "ref_name =~ fake*_dfh_*"]
foreach cell $macro_cells {
  dict set register_name [get_full_name $cell] [get_full_name $cell]
}
set map [open $out/registers.map w]
dict for {cell name} $register_name {
  puts $map "$cell $name"
}
close $map
puts "[dict size $register_name] registers and macros mapped"

# Rows are the units beneath dfh_top, or the sub-module instances of one unit, taken from the
# first u_ instance in the rtl name of a register.
proc group_of {cell_name} {
  global by_unit register_name top
  if {$by_unit} {
    set slash [string first / $cell_name]
    if {$slash < 0} {
      return top
    }
    set instance [lindex [split [string range $cell_name 0 [expr {$slash - 1}]] .] end]
    regsub {\[.*} $instance {} instance
    return $instance
  }
  set name $cell_name
  if {[dict exists $register_name $cell_name]} {
    set name [dict get $register_name $cell_name]
  }
  set parts [lrange [split $name .] 0 end-1]
  foreach part $parts {
    if {[string match u_* $part]} {
      regsub {\[.*} $part {} part
      return $part
    }
  }
  if {[llength $parts] > 0} {
    regsub {\[.*} [lindex $parts 0] {} part
    return $part
  }
  return $top
}

proc cell_of {pin} {
  if {[string first / [get_full_name $pin]] < 0} {
    return ""
  }
  return [get_cells -of_objects $pin]
}

proc pin_name {pin} {
  global register_name gate_latch
  if {[dict exists $gate_latch [get_full_name $pin]]} {
    return "[dict get $register_name [get_full_name [dict get $gate_latch [get_full_name $pin]]]] (gating check)"
  }
  set cell [cell_of $pin]
  if {$cell eq ""} {
    return [get_full_name $pin]
  }
  set cell_name [get_full_name $cell]
  if {[dict exists $register_name $cell_name]} {
    set name [dict get $register_name $cell_name]
    if {[string match fake* [get_property $cell ref_name]]} {
      append name /[get_property $pin lib_pin_name]
    } elseif {[regexp {^D[HL]L} [get_property $cell ref_name]]} {
      append name " (latch opening)"
    }
    return $name
  }
  return [get_full_name $pin]
}

proc pin_group {pin} {
  global gate_latch
  if {[dict exists $gate_latch [get_full_name $pin]]} {
    return [group_of [get_full_name [dict get $gate_latch [get_full_name $pin]]]]
  }
  set cell [cell_of $pin]
  if {$cell eq ""} {
    return port
  }
  return [group_of [get_full_name $cell]]
}

# cells per unit before buffering, or registers per instance, since the logic of a flattened unit
# keeps no instance name
set cells [dict create]
if {$by_unit} {
  foreach cell [get_cells -hierarchical *] {
    dict incr cells [group_of [get_full_name $cell]]
  }
} else {
  dict for {cell name} $register_name {
    dict incr cells [group_of $cell]
  }
}

puts "before repair_design:"
report_wns
report_tns

# no placement and no wire-load model in the asap7 libraries, so wires are zero
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_max_fanout 32 [current_design]
repair_design -pre_placement
report_design_area

# worst endpoint of each kind per row
set worst [dict create]
proc note {group kind pin slack} {
  global worst
  if {$slack eq "" || $slack eq "INF"} {
    return
  }
  if {![dict exists $worst $group $kind] || $slack < [lindex [dict get $worst $group $kind] 0]} {
    dict set worst $group $kind [list $slack $pin]
  }
}

foreach cell [all_registers -edge_triggered -cells] {
  if {[string match fake* [get_property $cell ref_name]]} {
    continue
  }
  set group [group_of [get_full_name $cell]]
  foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
    if {[get_property $pin lib_pin_name] ne "CLK"} {
      note $group flop $pin [get_property $pin slack_max]
    }
  }
}

foreach cell $macro_cells {
  set group [group_of [get_full_name $cell]]
  foreach pin [get_pins -of_objects $cell] {
    if {[get_property $pin direction] eq "output"} {
      note $group ram_out $pin [get_property $pin slack_max]
    } elseif {[get_property $pin lib_pin_name] ne "i_clk"} {
      note $group ram_in $pin [get_property $pin slack_max]
    }
  }
}

# the gating check sits on the and gate behind the latch, past any buffer that repair added
proc gating_pins {pin} {
  set found {}
  foreach load [get_pins -quiet -of_objects [get_nets -of_objects $pin] -filter "direction == input"] {
    set cell [get_cells -of_objects $load]
    if {[regexp {^(BUF|HB)} [get_property $cell ref_name]]} {
      foreach output [get_pins -of_objects $cell -filter "direction == output"] {
        lappend found {*}[gating_pins $output]
      }
    } else {
      lappend found $load
    }
  }
  return $found
}
set gate_latch [dict create]
foreach cell $latches {
  set group [group_of [get_full_name $cell]]
  foreach pin [gating_pins [get_pins -of_objects $cell -filter "direction == output"]] {
    dict set gate_latch [get_full_name $pin] $cell
    note $group gate $pin [get_property $pin slack_max]
  }
}

foreach port [all_outputs] {
  note port output $port [get_property $port slack_max]
}

# OpenSTA frees the paths of one search at the next, so each path is read out at once
proc path_facts {path} {
  set depth 0
  set points [get_property $path points]
  foreach point [lrange $points 1 end] {
    set pin [get_property $point pin]
    set cell [cell_of $pin]
    if {$cell ne "" && [get_property $pin direction] eq "output"
        && ![regexp {^(BUF|INV|HB)} [get_property $cell ref_name]]} {
      incr depth
    }
  }
  return [dict create start [get_property $path startpoint] end [get_property $path endpoint] \
    slack [get_property $path slack] depth $depth arrival [get_property [lindex $points end] arrival]]
}

proc worst_path {args} {
  set paths [find_timing_paths -path_delay max {*}$args]
  if {[llength $paths] == 0} {
    return ""
  }
  return [path_facts [lindex $paths 0]]
}

# A path into a gating check starts at the latch. When the enable arrives after the latch opens,
# it is joined to the worst path into the latch D pin, which is found as unconstrained because the
# pin is no longer a check.
proc traced {facts} {
  global gate_latch half_period
  set end [get_full_name [dict get $facts end]]
  if {[dict exists $gate_latch $end]} {
    set d_pin [get_pins -of_objects [dict get $gate_latch $end] -filter "lib_pin_name == D"]
    set inner [worst_path -to $d_pin -unconstrained]
    if {$inner ne "" && [dict get $inner arrival] > $half_period} {
      dict set facts start [dict get $inner start]
      dict set facts latch $d_pin
      dict incr facts depth [dict get $inner depth]
    }
  }
  return $facts
}

proc format_slack {value} {
  if {$value eq ""} {
    return "-"
  }
  return [format %.1f $value]
}

# per-row table, closed by the worst of every row
foreach group [dict keys $worst] {
  if {$group ne "port"} {
    dict for {kind entry} [dict get $worst $group] {
      note all $kind [lindex $entry 1] [lindex $entry 0]
    }
  }
}
dict set cells all [expr [join [dict values $cells] +]]
set rows [expr {$by_unit ? [concat $units top] : [lsort [lsearch -all -inline -not -exact [dict keys $cells] all]]}]
foreach group [dict keys $worst] {
  if {$group ni {port all} && [lsearch -exact $rows $group] < 0} {
    lappend rows $group
  }
}
lappend rows all
set row_endpoints {}
set report [open $out/unit_slack.rpt w]
puts $report [format "%-16s %9s %9s %9s %9s %8s  %s" [expr {$by_unit ? "unit" : "instance"}] flop gate \
  ram_in ram_out [expr {$by_unit ? "cells" : "regs"}] "worst flop path"]
foreach group $rows {
  set figures {}
  foreach kind {flop gate ram_in ram_out} {
    if {[dict exists $worst $group $kind]} {
      lappend figures [format_slack [lindex [dict get $worst $group $kind] 0]]
    } else {
      lappend figures -
    }
  }
  set count [expr {[dict exists $cells $group] ? [dict get $cells $group] : 0}]
  set detail ""
  if {[dict exists $worst $group flop]} {
    set pin [lindex [dict get $worst $group flop] 1]
    set detail "[pin_name [dict get [worst_path -to $pin] start]] -> [pin_name $pin]"
    lappend row_endpoints $pin
  }
  puts $report [format "%-16s %9s %9s %9s %9s %8d  %s" $group {*}$figures $count $detail]
}
if {[dict exists $worst port output]} {
  lassign [dict get $worst port output] slack pin
  puts $report "worst output port [get_full_name $pin] [format_slack $slack]"
}
close $report

# worst gate of each row, traced back through its latch
set gate_report [open $out/gate_slack.rpt w]
puts $gate_report [format "%-16s %9s %5s  %s" [expr {$by_unit ? "unit" : "instance"}] slack depth "startpoint -> latch"]
foreach group $rows {
  if {[dict exists $worst $group gate]} {
    lassign [dict get $worst $group gate] slack pin
    set facts [traced [worst_path -to $pin]]
    set latch [dict get $gate_latch [get_full_name $pin]]
    puts $gate_report [format "%-16s %9s %5d  %s -> %s" $group [format_slack $slack] [dict get $facts depth] \
      [pin_name [dict get $facts start]] [dict get $register_name [get_full_name $latch]]]
  }
}
close $gate_report

# ten worst paths of every check, gating checks included
set worst_paths {}
foreach path [find_timing_paths -path_delay max -group_path_count 10 -endpoint_path_count 1 -sort_by_slack] {
  lappend worst_paths [path_facts $path]
}
set worst_paths [lsort -real -index 5 $worst_paths]
set worst_report [open $out/worst_paths.rpt w]
puts $worst_report [format "%9s %5s  %-8s %-8s  %s" slack depth start end "startpoint -> endpoint"]
file delete $out/timing_max.rpt
foreach facts [lrange $worst_paths 0 9] {
  set facts [traced $facts]
  set start [dict get $facts start]
  set end [dict get $facts end]
  puts $worst_report [format "%9s %5d  %-8s %-8s  %s -> %s" [format_slack [dict get $facts slack]] \
    [dict get $facts depth] [pin_group $start] [pin_group $end] [pin_name $start] [pin_name $end]]
  if {[dict exists $facts latch]} {
    report_checks -to [dict get $facts latch] -unconstrained -fields {slew cap fanout} -digits 1 >> $out/timing_max.rpt
  }
  report_checks -to $end -fields {slew cap fanout} -digits 1 >> $out/timing_max.rpt
}
close $worst_report
foreach pin $row_endpoints {
  report_checks -to $pin -fields {slew cap fanout} -digits 1 >> $out/timing_max.rpt
}

# every reported check, those between units included, must carry the setup uncertainty
set checks 0
set uncertain 0
set timing [open $out/timing_max.rpt]
foreach line [split [read $timing] \n] {
  if {[regexp {slack \((MET|VIOLATED)\)} $line]} {
    incr checks
  }
  if {[regexp {^\s*-[1-9][\d.]*\s+\S+\s+clock uncertainty} $line]} {
    incr uncertain
  }
}
close $timing
if {$checks == 0 || $uncertain != $checks} {
  fail "$uncertain of $checks reported checks carry the setup clock uncertainty"
}
puts "setup clock uncertainty on $uncertain of $checks reported checks"

# report_wns stops at zero, so the signed worst slack is written beside it for the check below
set worst [worst_slack -max]
report_tns > $out/tns.rpt
report_wns >> $out/tns.rpt
set summary [open $out/tns.rpt a]
puts $summary [format "worst slack max %.1f" $worst]
close $summary
report_wns
report_tns
puts [exec cat $out/unit_slack.rpt]
puts [exec cat $out/gate_slack.rpt]
puts [exec cat $out/worst_paths.rpt]
if {![string is double -strict $worst] || abs($worst) > 1e6} {
  fail "no worst setup slack, every path unconstrained"
}
if {$worst < 0} {
  fail [format "negative setup slack, worst %.1f ps" $worst]
}
exit
