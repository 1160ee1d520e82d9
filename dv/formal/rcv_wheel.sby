[options]
mode bmc
depth 14

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D FORMAL --top dfh_rcv_wheel_wrap dfh_pkg.sv dfh_ram_1r1w.sv dfh_rcv_pkg.sv dfh_rcv_wheel_place.sv dfh_rcv_wheel_lists.sv dfh_rcv_wheel_update.sv dfh_rcv_wheel_walk.sv dfh_rcv_wheel.sv dfh_rcv_wheel_props.sv rcv_wheel_bind.sv dfh_rcv_wheel_wrap.sv
prep -top dfh_rcv_wheel_wrap
chformal -assert2assume c:* c:*a_wheel_not_early %d

[files]
../../rtl/dfh_pkg.sv
../../rtl/common/dfh_ram_1r1w.sv
../../rtl/rcv/dfh_rcv_pkg.sv
../../rtl/rcv/dfh_rcv_wheel_place.sv
../../rtl/rcv/dfh_rcv_wheel_lists.sv
../../rtl/rcv/dfh_rcv_wheel_update.sv
../../rtl/rcv/dfh_rcv_wheel_walk.sv
../../rtl/rcv/dfh_rcv_wheel.sv
dfh_rcv_wheel_props.sv
rcv_wheel_bind.sv
dfh_rcv_wheel_wrap.sv
