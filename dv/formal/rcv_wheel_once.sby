[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top dfh_rcv_wheel_wrap dfh_pkg.sv dfh_ram_1r1w.sv dfh_rcv_pkg.sv dfh_rcv_wheel_place.sv dfh_rcv_wheel_lists.sv dfh_rcv_wheel_update.sv dfh_rcv_wheel_walk.sv dfh_rcv_wheel.sv dfh_rcv_wheel_props.sv rcv_wheel_bind.sv dfh_rcv_wheel_lists_props.sv rcv_wheel_lists_bind.sv dfh_rcv_wheel_wrap.sv
prep -top dfh_rcv_wheel_wrap
chformal -remove c:*a_wheel_not_early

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
dfh_rcv_wheel_lists_props.sv
rcv_wheel_lists_bind.sv
dfh_rcv_wheel_wrap.sv
