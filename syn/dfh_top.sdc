# 384 MHz, asap7 units are picoseconds
create_clock -name core_clock -period 2604 [get_ports i_clk]

# Before placement there are no wires and no clock tree, so 260 ps of setup uncertainty stands in
# for wire delay and skew. Paths between units inside dfh_top get the same margin.
set_clock_uncertainty -setup 260 [get_clocks core_clock]

# The test mode is a static pin that forces every clock gate open during scan. It never toggles
# in mission mode, so it is held at 0 for timing.
if {[llength [get_ports -quiet i_test_mode]] > 0} {
  set_case_analysis 0 [get_ports i_test_mode]
}

# the reset is not buffered before placement, so only data pins are timed
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports i_rst_n]]
set_input_delay 520 -clock core_clock $data_inputs
set_output_delay 520 -clock core_clock [all_outputs]
set_false_path -from [get_ports i_rst_n]
