source [file dirname [file normalize [info script]]]/../ram_macros.tcl

yosys read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions --top $::env(DESIGN_NAME) {*}$::env(VERILOG_FILES)
yosys hierarchy -top $::env(DESIGN_NAME)
set pairs [map_ram_macros $::env(DFH_MACRO_DIR) $::env(DFH_MACRO_DIR)/arrays.txt 1 1]
set listing [open $::env(DFH_MACRO_DIR)/macros.txt w]
foreach {module view} $pairs {
  puts $listing "$module $view"
}
close $listing
