rtl/rcv/dfh_rcv_pkg.sv
rtl/rcv/dfh_rcv_intake.sv
rtl/rcv/dfh_rcv_wheel.sv
rtl/rcv/dfh_rcv_regs.sv
rtl/rcv/dfh_rcv_build.sv
rtl/rcv/dfh_rcv.sv
