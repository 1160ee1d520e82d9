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
