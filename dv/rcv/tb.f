rtl/dfh_pkg.sv
rtl/common/dfh_ram_1r1w.sv
rtl/common/dfh_fifo.sv
rtl/common/dfh_clk_gate.sv
rtl/rcv/dfh_rcv_pkg.sv
rtl/rcv/dfh_rcv_time.sv
rtl/rcv/dfh_rcv_intake.sv
rtl/rcv/dfh_rcv_wheel_place.sv
rtl/rcv/dfh_rcv_wheel_lists.sv
rtl/rcv/dfh_rcv_wheel_update.sv
rtl/rcv/dfh_rcv_wheel_walk.sv
rtl/rcv/dfh_rcv_wheel.sv
rtl/rcv/dfh_rcv_regs.sv
rtl/rcv/dfh_rcv_build.sv
rtl/rcv/dfh_rcv.sv
dv/rcv/tb_dfh_rcv.sv
dv/formal/dfh_fifo_props.sv
dv/formal/fifo_bind.sv
dv/formal/dfh_rcv_wheel_props.sv
dv/formal/rcv_wheel_bind.sv
dv/formal/dfh_rcv_wheel_lists_props.sv
dv/formal/rcv_wheel_lists_bind.sv
