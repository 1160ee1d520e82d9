source [file dirname [file normalize [info script]]]/../ram_macros.tcl

# the views were written before the flow started, since the flow reads them as ADDITIONAL_LIBS
set pairs [map_ram_macros $::env(DFH_MACRO_DIR) $::env(DFH_MACRO_DIR)/arrays.txt 1 0]
puts "[expr {[llength $pairs] / 2}] ram wrappers mapped to macros"
hierarchy -top $::env(DESIGN_NAME)
