# 384 MHz, asap7 units are picoseconds
create_clock -name core_clock -period 2604 [get_ports i_clk]

# every port but the clock, reset included, since the layout buffers the reset like any other net
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay -max 520 -clock core_clock $inputs
set_input_delay -min 52 -clock core_clock $inputs
set_output_delay -max 520 -clock core_clock [all_outputs]
set_output_delay -min -52 -clock core_clock [all_outputs]
