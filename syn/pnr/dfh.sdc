# 384 MHz, asap7 units are picoseconds
create_clock -name core_clock -period 2604 [get_ports i_clk]

# The ports face flops of the neighbouring units on the same clock tree, so every delay is given
# from the clock at one of this unit's flops. Measured from the clock port instead, each input
# flop would need the whole insertion delay of the tree in hold buffers.
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]

# every port but the clock, reset included, since the layout buffers the reset like any other net
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay -max 520 -clock core_clock -reference_pin $reference $inputs
set_input_delay -min 52 -clock core_clock -reference_pin $reference $inputs
set_output_delay -max 520 -clock core_clock -reference_pin $reference [all_outputs]
set_output_delay -min -52 -clock core_clock -reference_pin $reference [all_outputs]
