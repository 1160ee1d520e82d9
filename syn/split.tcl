# The count runs synth.tcl itself with its flatten step taken out, so that the mapping cannot drift
# from make synth-<unit>. A copy or a switch in synth.tcl would change the stamp that lets make synth
# keep its unit netlists.
set synth_file [file join [file dirname [file normalize [info script]]] synth.tcl]
set source [open $synth_file]
set script [read $source]
close $source
if {[regsub -all -line {^yosys flatten$} $script {} script] != 1} {
  error "expected exactly one flatten step in $synth_file"
}
set ::env(SYNTH_REUSE) ""
eval $script
