set top $::env(POWER_TOP)
set scope $::env(POWER_SCOPE)
set out $::env(POWER_OUT)

# the first library sets the units of the constraints, so the cells (ps) go before the macros (ns)
foreach lib [concat $::env(POWER_CELL_LIBS) $::env(POWER_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $::env(POWER_NETLIST)
link_design $top

# A unit alone is clocked by a gated clock of the block, whose traced activity OpenSTA would not
# take on a clock port, so its clock is virtual and the port is annotated as an input.
if {$scope eq ""} {
  read_sdc syn/dfh.sdc
} else {
  create_clock -name core_clock -period 2604
}

# activity per bit from the workload, as toggles per clock cycle and time high
set activity [dict create]
set vectors [dict create]
set arrays [dict create]
set source [open $::env(ACTIVITY)]
gets $source header
set prefix_length [string length $scope]
while {[gets $source line] >= 0} {
  lassign $line kind name toggles duty
  if {$kind eq "port" && $scope eq ""} {
    dict set activity port:$name [list $toggles $duty]
    continue
  }
  if {$kind ne "net" || [string compare -length $prefix_length $scope $name] != 0} {
    continue
  }
  set name [string range $name $prefix_length end]
  dict set activity net:$name [list $toggles $duty]
  # busiest bit of each vector, for register bits that synthesis renumbered
  if {[regexp {^(.*)\[\d+\]$} $name -> base]} {
    if {![dict exists $vectors $base] || [lindex [dict get $vectors $base] 0] < $toggles} {
      dict set vectors $base [list $toggles $duty]
    }
  }
  # every bit of an unpacked array adds to the array and to each of its rows
  if {[regexp {^(.*\])\[\d+\]$} $name -> row]} {
    while {[regexp {^(.*)\[\d+\]$} $row -> row]} {
      lassign [expr {[dict exists $arrays $row] ? [dict get $arrays $row] : {0.0 0.0 0}}] sum_toggles sum_duty bits
      dict set arrays $row [list [expr {$sum_toggles + $toggles}] [expr {$sum_duty + $duty}] [incr bits]]
    }
  }
}
close $source
puts "$header, [dict size $activity] traced bits"

# a net is looked up under its rtl name, with the unit instance path joined by a dot
proc rtl_name {object} {
  return [string map {/ . \\ {}} [get_full_name $object]]
}

# the unit instance of a pin, or glue for the logic between the units
proc unit_of {pin} {
  global scope
  set path [split [string map {\\ {}} [get_full_name $pin]] /]
  if {$scope ne ""} {
    set instance [string trimright $scope .]
  } elseif {[llength $path] < 3} {
    return glue
  } else {
    set instance [lindex $path 0]
  }
  return [regsub {^g_port\[(\d+)\]\.(\w+)$} $instance {\2[\1]}]
}

set failures 0
set missing [open $out.unannotated w]
proc fail {kind pin} {
  global failures missing
  puts $missing "$kind [get_full_name $pin] [rtl_name [get_nets -quiet -of_objects $pin]]"
  incr failures
}

# data inputs by their port name, or by their name in the unit scope for a unit alone
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name eq "i_clk" && $scope eq ""} {
    continue
  }
  set key [expr {$scope eq "" ? "port:$name" : "net:$name"}]
  if {![dict exists $activity $key]} {
    puts $missing "port $name"
    incr failures
    continue
  }
  lassign [dict get $activity $key] toggles duty
  set_power_activity -input_ports $port -activity $toggles -duty $duty
}

# Every driver pin whose net carries a traced name takes its activity. This covers register,
# latch and macro outputs, the gated clocks and the named nets between gates, and the rest of
# the logic is propagated from them.
set annotated [dict create]
foreach net [get_nets -hierarchical *] {
  set name [rtl_name $net]
  if {![dict exists $activity net:$name]} {
    continue
  }
  lassign [dict get $activity net:$name] toggles duty
  foreach pin [get_pins -quiet -of_objects $net -filter "direction == output"] {
    if {[get_property $pin is_hierarchical] || [dict exists $annotated $pin]} {
      continue
    }
    set_power_activity -pins $pin -activity $toggles -duty $duty
    dict set annotated $pin traced
  }
}

# OpenSTA gives tie cells the default activity of an input, so they are held at their level
foreach cell [get_cells -hierarchical -filter "ref_name =~ TIE*"] {
  set duty [string match TIEHI* [get_property $cell ref_name]]
  foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
    set_power_activity -pins $pin -activity 0 -duty $duty
    dict set annotated $pin tied
  }
}

# the clock net of a register, by its rtl name
proc clock_of {cell} {
  foreach clock_pin [get_pins -quiet -of_objects $cell -filter "is_clock == 1"] {
    return [rtl_name [get_nets -quiet -of_objects $clock_pin]]
  }
  return ""
}

# The macro views of the power flow hold their read data in a flop, so they are registers here.
# A register output without a traced name takes the busiest traced bit of its vector (a recoded
# state register) or the one bit of a one-bit vector. A register bit of an unpacked array, which
# synthesis flattens into one vector, takes the mean of the traced bits of that array or row. A
# register is held still when its traced clock never ticked in the window.
set registers [dict create]
set unmatched [list]
set clock_sums [dict create]
foreach cell [all_registers -cells] {
  set kind [expr {[string match fake* [get_property $cell ref_name]] ? "macro" : "register"}]
  set clock [clock_of $cell]
  foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
    dict set registers $pin $kind
    set name [rtl_name [get_nets -quiet -of_objects $pin]]
    if {[dict exists $annotated $pin]} {
      if {[dict exists $activity net:$name]} {
        dict lappend clock_sums $clock [dict get $activity net:$name]
      }
    } elseif {[regexp {^(.*)\[\d+\]$} $name -> base] && [dict exists $vectors $base]} {
      lassign [dict get $vectors $base] toggles duty
      set_power_activity -pins $pin -activity $toggles -duty $duty
      dict set annotated $pin vector
    } elseif {![string match {*\]} $name] && [dict exists $activity "net:$name\[0\]"]} {
      lassign [dict get $activity "net:$name\[0\]"] toggles duty
      set_power_activity -pins $pin -activity $toggles -duty $duty
      dict set annotated $pin vector
    } elseif {[regexp {^(.*)\[\d+\]$} $name -> base] && [dict exists $arrays $base]} {
      lassign [dict get $arrays $base] sum_toggles sum_duty bits
      set_power_activity -pins $pin -activity [expr {$sum_toggles / $bits}] -duty [expr {$sum_duty / $bits}]
      dict set annotated $pin array
    } elseif {[dict exists $activity net:$clock] && [lindex [dict get $activity net:$clock] 0] == 0} {
      set_power_activity -pins $pin -activity 0 -duty 0
      dict set annotated $pin stopped
    } else {
      lappend unmatched $pin $kind $clock
    }
  }
}

# Synthesis leaves some registers with no rtl name at all. Each takes the mean traced activity of
# the registers on its clock net, and any other would be propagated from its data input as if its
# clock ran, so it fails the run.
foreach {pin kind clock} $unmatched {
  if {![dict exists $clock_sums $clock]} {
    fail $kind $pin
    continue
  }
  set toggles 0.0
  set duty 0.0
  set samples [dict get $clock_sums $clock]
  foreach sample $samples {
    set toggles [expr {$toggles + [lindex $sample 0]}]
    set duty [expr {$duty + [lindex $sample 1]}]
  }
  set_power_activity -pins $pin -activity [expr {$toggles / [llength $samples]}] \
    -duty [expr {$duty / [llength $samples]}]
  dict set annotated $pin mean
}

# the trace is no longer needed, and its dictionaries are large on the whole block
unset activity vectors arrays clock_sums

set macro_list [open $out.macros w]
foreach cell [get_cells -hierarchical -filter "ref_name =~ fake*"] {
  puts $macro_list "[get_full_name $cell] [get_property $cell ref_name]"
}
close $macro_list

# every gated clock must be traced, because propagation through a gate gives the full clock
set gated_clocks [list]
foreach latch [all_registers -level_sensitive -cells] {
  foreach latch_pin [get_pins -of_objects $latch -filter "direction == output"] {
    foreach load [get_pins -quiet -of_objects [get_nets -of_objects $latch_pin] -filter "direction == input"] {
      foreach pin [get_pins -of_objects [get_cells -of_objects $load] -filter "direction == output"] {
        if {[get_property $pin clocks] eq ""} {
          continue
        }
        lappend gated_clocks $pin
        if {![dict exists $annotated $pin]} {
          fail clock $pin
        }
      }
    }
  }
}
close $missing

# A gated clock has no clock tree before layout, so one gate drives every register of its unit
# with a slew of several nanoseconds, and OpenSTA caps the toggle rate of a pin at one over its
# slew. The gate outputs and the register clock pins are given no slew to avoid that cap. Their
# energy is taken at the ideal clock slew in any case.
set_assigned_transition 0 [concat $gated_clocks [all_registers -clock_pins]]

# Census of every cell output by the origin of its activity: traced, taken from the vector or
# the array, held still, propagated by OpenSTA, a clock, or none. Registers and macro outputs
# are counted apart and must all be traced or estimated from the trace.
set census [dict create]
set units [dict create]
foreach pin [get_pins -hierarchical * -filter "direction == output"] {
  if {[get_property $pin is_hierarchical]} {
    continue
  }
  set unit [unit_of $pin]
  if {[dict exists $annotated $pin]} {
    set origin [dict get $annotated $pin]
  } else {
    set origin [lindex [get_property $pin activity] 2]
    if {$origin eq "user"} {
      set origin traced
    }
  }
  set group [expr {[dict exists $registers $pin] ? [dict get $registers $pin] : "logic"}]
  dict incr census $unit,$group,$origin
  dict set units $unit 1
}
set origins {traced vector array stopped mean tied propagated clock constant unknown}
puts [format "%-10s %-8s %8s %8s %8s %8s %8s %8s %10s %8s %8s %8s %8s" unit pins {*}$origins other]
foreach unit [lsort [dict keys $units]] {
  foreach group {register macro logic} {
    set row [list]
    set other 0
    foreach key [dict keys $census $unit,$group,*] {
      set origin [lindex [split $key ,] 2]
      if {[lsearch -exact $origins $origin] < 0} {
        incr other [dict get $census $key]
        puts "other origin $key [dict get $census $key]"
      }
    }
    foreach origin $origins {
      lappend row [expr {[dict exists $census $unit,$group,$origin] ? [dict get $census $unit,$group,$origin] : 0}]
    }
    puts [format "annotation %-10s %-8s %8d %8d %8d %8d %8d %8d %8d %10d %8d %8d %8d" $unit $group {*}$row $other]
  }
}

if {$failures > 0} {
  puts "error: $failures inputs, register, macro or gated clock outputs have no traced activity,\
    see $out.unannotated"
  exit 1
}

unset annotated registers census units

# one pass over every cell, the totals are summed from it
report_power -instances [get_cells -hierarchical *] -format json > $out.instances.json
exit
