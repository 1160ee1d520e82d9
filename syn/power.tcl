set netlist $::env(NETLIST_DIR)
read_lef $::env(PLATFORM)/lef/asap7_tech_1x_201209.lef
read_lef $::env(PLATFORM)/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lib [glob $netlist/lib/*.lib] {
  read_liberty $lib
}
read_verilog $netlist/macros.v
read_verilog $netlist/dfh_top.v
link_design dfh_top
read_sdc syn/dfh_top.sdc

# activity per bit from the workload, as toggles per clock cycle and time high
set activity [dict create]
set source [open $::env(ACTIVITY)]
gets $source header
while {[gets $source line] >= 0} {
  lassign $line kind name toggles duty
  dict set activity $kind:$name [list $toggles $duty]
}
close $source
puts "$header, [dict size $activity] traced bits"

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

# register and latch outputs, named after their rtl signal; sta propagates the rest
set registers 0
set annotated 0
foreach cell [all_registers -cells] {
  foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
    incr registers
    set net [get_nets -quiet -of_objects $pin]
    if {$net eq ""} {
      continue
    }
    set name [string map {\\ {}} [get_full_name $net]]
    if {[dict exists $activity net:$name]} {
      lassign [dict get $activity net:$name] toggles duty
      set_power_activity -pins $pin -activity $toggles -duty $duty
      incr annotated
    }
  }
}

# gated clocks, so that their loads see the traced edges rather than a product of probabilities
set clocks 0
foreach net [get_nets -quiet *clk*] {
  set name [string map {\\ {}} [get_full_name $net]]
  if {[dict exists $activity net:$name]} {
    lassign [dict get $activity net:$name] toggles duty
    foreach pin [get_pins -quiet -of_objects $net -filter "direction == output"] {
      set_power_activity -pins $pin -activity $toggles -duty $duty
      incr clocks
    }
  }
}
puts "annotated: $ports of [llength [all_inputs]] inputs, $annotated of $registers register outputs, $clocks clock nets"

# the netlist has no clock tree, so each gate output drives thousands of clock pins at a slew far
# outside the library tables, and flops behind a gate are undercounted until the gates are buffered
report_power
exit
