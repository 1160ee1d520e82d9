set netlist $::env(NETLIST_DIR)
set out $::env(POWER_OUT)
foreach lib [glob $netlist/lib/*.lib] {
  read_liberty $lib
}
read_verilog $netlist/macros.v
read_verilog $netlist/dfh_top.v
link_design dfh_top
read_sdc syn/dfh_top.sdc

# activity per bit from the workload, as toggles per clock cycle and time high
set activity [dict create]
set vectors [dict create]
set source [open $::env(ACTIVITY)]
gets $source header
while {[gets $source line] >= 0} {
  lassign $line kind name toggles duty
  dict set activity $kind:$name [list $toggles $duty]
  # busiest bit of each vector, for register bits that synthesis renumbered
  if {[regexp {^(.*)\[\d+\]$} $name -> base]} {
    if {![dict exists $vectors $base] || [lindex [dict get $vectors $base] 0] < $toggles} {
      dict set vectors $base [list $toggles $duty]
    }
  }
}
close $source
puts "$header, [dict size $activity] traced bits"

# a net is looked up under its rtl name, with the unit instance path joined by a dot
proc rtl_name {net} {
  return [string map {/ . \\ {}} [get_full_name $net]]
}

# inputs other than the clock, whose activity comes from its definition
set ports 0
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name ne "i_clk" && [dict exists $activity port:$name]} {
    lassign [dict get $activity port:$name] toggles duty
    set_power_activity -input_ports $port -activity $toggles -duty $duty
    incr ports
  }
}

# Register and latch outputs, by their rtl name. A bit with no traced twin (a recoded state
# register) takes the busiest bit of its vector, and a register whose clock never ticked in the
# window (a flop array inside a small memory wrapper, whose contents are not traced) is held still.
# Only what remains takes the default activity of OpenSTA.
set registers 0
set annotated 0
set estimated 0
set stopped 0
set missing [open $out.unannotated w]
foreach cell [all_registers -cells] {
  foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
    incr registers
    set net [get_nets -quiet -of_objects $pin]
    if {$net eq ""} {
      continue
    }
    set name [rtl_name $net]
    if {[dict exists $activity net:$name]} {
      lassign [dict get $activity net:$name] toggles duty
      set_power_activity -pins $pin -activity $toggles -duty $duty
      incr annotated
      continue
    }
    if {[regexp {^(.*)\[\d+\]$} $name -> base] && [dict exists $vectors $base]} {
      lassign [dict get $vectors $base] toggles duty
      set_power_activity -pins $pin -activity $toggles -duty $duty
      incr estimated
      continue
    }
    set clock_toggles ""
    foreach clock_pin [get_pins -quiet -of_objects $cell -filter "is_clock == 1"] {
      set clock_net [get_nets -quiet -of_objects $clock_pin]
      if {$clock_net ne "" && [dict exists $activity net:[rtl_name $clock_net]]} {
        set clock_toggles [lindex [dict get $activity net:[rtl_name $clock_net]] 0]
      }
    }
    if {$clock_toggles ne "" && $clock_toggles == 0} {
      set_power_activity -pins $pin -activity 0 -duty 0
      incr stopped
      continue
    }
    puts $missing "[get_full_name $cell] $name"
  }
}
close $missing

# gated clocks, from the traced output of each clock gate rather than the product of the clock
# and the latched enable that propagation would give
set clocks 0
set clock_report [open $out.clocks w]
foreach latch [all_registers -level_sensitive -cells] {
  foreach latch_pin [get_pins -of_objects $latch -filter "direction == output"] {
    foreach load [get_pins -quiet -of_objects [get_nets -of_objects $latch_pin] -filter "direction == input"] {
      set gate [get_cells -of_objects $load]
      foreach pin [get_pins -of_objects $gate -filter "direction == output"] {
        if {[get_property $pin clocks] eq ""} {
          continue
        }
        set name [rtl_name [get_nets -of_objects $pin]]
        if {[dict exists $activity net:$name]} {
          lassign [dict get $activity net:$name] toggles duty
          set_power_activity -pins $pin -activity $toggles -duty $duty
          puts $clock_report [format "%-50s %8.4f %6.3f" $name $toggles $duty]
          incr clocks
        } else {
          puts $clock_report [format "%-50s not traced" $name]
        }
      }
    }
  }
}
close $clock_report

# memory macros are empty shells with no liberty model, so they add nothing
set shells [open $netlist/macros.txt]
set macros [llength [split [string trim [read $shells]] "\n"]]
close $shells
puts "annotated: $ports of [expr {[llength [all_inputs]] - 1}] data inputs,\
  $annotated of $registers register and latch outputs, $clocks gated clocks"
puts "estimated: $estimated register outputs from the busiest bit of their vector,\
  $stopped held still because their clock never ticked"
puts "not modelled: $macros memory macro modules, no power model"

# one pass over every cell, the totals are summed from it
report_power -instances [get_cells -hierarchical *] -format json > $out.instances.json
exit
