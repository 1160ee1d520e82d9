[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top dfh_gap_rel_queue_wrap dfh_pkg.sv dfh_ram_1r1w.sv gap_clk_gate.sv dfh_group_gate.sv dfh_gap_pkg.sv dfh_gap_pick.sv dfh_gap_rel_queue.sv dfh_gap_rel_queue_props.sv dfh_gap_node_props.sv gap_rel_queue_bind.sv dfh_gap_rel_queue_wrap.sv
prep -top dfh_gap_rel_queue_wrap

[files]
../../rtl/dfh_pkg.sv
../../rtl/common/dfh_ram_1r1w.sv
gap_clk_gate.sv
../../rtl/common/dfh_group_gate.sv
../../rtl/gap/dfh_gap_pkg.sv
../../rtl/gap/dfh_gap_pick.sv
../../rtl/gap/dfh_gap_rel_queue.sv
dfh_gap_rel_queue_props.sv
dfh_gap_node_props.sv
gap_rel_queue_bind.sv
dfh_gap_rel_queue_wrap.sv
