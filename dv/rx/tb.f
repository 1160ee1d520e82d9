rtl/dfh_pkg.sv
rtl/common/dfh_ram_1r1w.sv
rtl/common/dfh_fifo.sv
rtl/common/dfh_clk_gate.sv
rtl/rx/dfh_rx_pkg.sv
rtl/rx/dfh_rx_input.sv
rtl/rx/dfh_rx_parse.sv
rtl/rx/dfh_rx_check.sv
rtl/rx/dfh_rx_store.sv
rtl/rx/dfh_rx_sum.sv
rtl/rx/dfh_rx_drain.sv
rtl/rx/dfh_rx.sv
dv/rx/tb_dfh_rx.sv
dv/formal/dfh_fifo_props.sv
dv/formal/fifo_bind.sv
