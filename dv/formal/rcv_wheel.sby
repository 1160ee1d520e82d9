[tasks]
records
links
time
rows
update
walk
due
level0
level1
level2
not_early

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top dfh_rcv_wheel_wrap dfh_pkg.sv dfh_ram_1r1w.sv dfh_fifo.sv dfh_rcv_pkg.sv dfh_rcv_wheel_place.sv dfh_rcv_wheel_lists.sv dfh_rcv_wheel_update.sv dfh_rcv_wheel_walk.sv dfh_rcv_wheel.sv dfh_rcv_wheel_props.sv rcv_wheel_bind.sv dfh_rcv_wheel_lists_props.sv rcv_wheel_lists_bind.sv dfh_rcv_wheel_wrap.sv
prep -top dfh_rcv_wheel_wrap
chformal -remove c:a_* c:*.a_*
chformal -assert2assume c:past_invariants
records: chformal -remove c:*_check c:open_check c:open_wait_check c:waiting_check c:armed_open_check c:walk_armed_check c:walk_state_check c:expire_once_check %u %u %u %u %u %u %d
links: chformal -remove c:*_check c:list_links_check c:list_heads_check c:list_op_check %u %u %d
time: chformal -remove c:*_check c:time_check %d
rows: chformal -remove c:*_check c:rows_check %d
update: chformal -remove c:*_check c:update_check %d
walk: chformal -remove c:*_check c:walk_check %d
due: chformal -remove c:*_check c:due_check %d
level0: chformal -remove c:*_check c:level0_check %d
level1: chformal -remove c:*_check c:level1_check %d
level2: chformal -remove c:*_check c:level2_check %d
not_early: chformal -remove c:*_check c:not_early_check %d

[files]
../../rtl/dfh_pkg.sv
../../rtl/common/dfh_ram_1r1w.sv
../../rtl/common/dfh_fifo.sv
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
