set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
set libs $::env(SYNTH_LIBS)
set platform $::env(PLATFORM)
set seq_lib [lsearch -inline $libs *SEQ*]
set liberty_args {}
foreach lib $libs {
  lappend liberty_args -liberty $lib
}
set dont_use_args {}
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use_args -dont_use $cell
}

yosys read_slang -D SYNTHESIS --keep-hierarchy --top $top -f $::env(SYNTH_LIST) {*}$::env(SYNTH_READ_ARGS)
yosys hierarchy -top $top
yosys proc
yosys memory_collect

# a unit netlist is kept while its elaborated rtl and the flow are unchanged
set stamp_file $out/stamp
if {$::env(SYNTH_REUSE) ne ""} {
  yosys setattr -unset src
  yosys setattr -mod -unset src
  yosys write_rtlil $out/elaborated.il
  set stamp [lindex [exec cat $out/elaborated.il {*}$::env(SYNTH_REUSE) | sha1sum] 0]
  file delete $out/elaborated.il
  if {[file exists $out/$top.v] && [file exists $stamp_file]} {
    set previous [open $stamp_file]
    set kept [expr {[gets $previous] eq $stamp}]
    close $previous
    if {$kept} {
      yosys log "netlist kept"
      exit
    }
  }
  file delete $stamp_file
}
# memory wrappers
source [file dirname [file normalize [info script]]]/ram_macros.tcl
file delete -force $out/macros
set pairs [map_ram_macros $out/macros $out/arrays.txt 0 1]
yosys hierarchy -top $top
set listing [open $out/macros.txt w]
foreach {module view} $pairs {
  puts $listing "$module $view"
}
close $listing

# coarse and fine steps of synth -flatten, without its two checks of the word-level netlist, whose
# edge database grows with the product of input and output widths of every wide mux and shift
yosys flatten
yosys opt_expr
yosys opt_clean
yosys opt -nodffe -nosdff
yosys fsm
yosys opt
yosys wreduce
yosys peepopt
yosys opt_clean
yosys alumacc
yosys share
yosys opt
yosys memory -nomap
yosys opt_clean
yosys opt -fast -full
yosys memory_map
yosys opt -full
yosys techmap
yosys opt -fast

# cell mapping
yosys techmap -map $platform/yoSys/cells_latch_R.v
yosys dfflibmap -liberty $seq_lib {*}$dont_use_args
yosys setundef -zero

yosys tee -q -o $out/gates.txt select -count t:*
set count_file [open $out/gates.txt]
regexp {(\d+) objects} [read $count_file] -> gates
close $count_file
yosys log "mapping $gates cells"
# abc.script sets no delay target, and -D would only fill the {D} of the built-in scripts
yosys abc -script [file normalize [file dirname [info script]]/abc.script] {*}$liberty_args {*}$dont_use_args
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys opt_clean -purge
foreach lib $libs {
  yosys read_liberty -lib $lib
}
yosys check
set stat_args $liberty_args
foreach lib [glob -nocomplain $out/macros/*.lib] {
  lappend stat_args -liberty $lib
}
yosys tee -o $out/area.rpt stat {*}$stat_args
yosys write_verilog -noattr -noexpr -nohex -nodec $out/$top.v
if {$::env(SYNTH_REUSE) ne ""} {
  set stamp_out [open $stamp_file w]
  puts $stamp_out $stamp
  close $stamp_out
}
