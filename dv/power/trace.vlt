`verilator_config

// the wrappers hold macro contents, which the netlist does not model
tracing_off -file "*dfh_ram_1r1w.sv"
tracing_off -file "*dfh_ram_1p.sv"
