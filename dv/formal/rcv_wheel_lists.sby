[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top dfh_rcv_wheel_lists_wrap dfh_pkg.sv dfh_rcv_pkg.sv dfh_rcv_wheel_lists.sv dfh_rcv_wheel_lists_props.sv rcv_wheel_lists_bind.sv dfh_rcv_wheel_lists_wrap.sv
prep -top dfh_rcv_wheel_lists_wrap

[files]
../../rtl/dfh_pkg.sv
../../rtl/rcv/dfh_rcv_pkg.sv
../../rtl/rcv/dfh_rcv_wheel_lists.sv
dfh_rcv_wheel_lists_props.sv
rcv_wheel_lists_bind.sv
dfh_rcv_wheel_lists_wrap.sv
