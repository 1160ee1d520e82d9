# 384 MHz, asap7 units are picoseconds
create_clock -name core_clock -period 2604 [get_ports i_clk]

# the reset is not buffered before placement, so only data pins are timed
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports i_rst_n]]
set_input_delay 520 -clock core_clock $data_inputs
set_output_delay 520 -clock core_clock [all_outputs]
set_false_path -from [get_ports i_rst_n]
