rtl/dfh_pkg.sv
rtl/common/dfh_ram_1r1w.sv
rtl/common/dfh_fifo.sv
rtl/common/dfh_clk_gate.sv
rtl/common/dfh_group_gate.sv
rtl/gap/dfh_gap_pkg.sv
rtl/gap/dfh_gap_pick.sv
rtl/gap/dfh_gap_queue.sv
rtl/gap/dfh_gap_pool.sv
rtl/gap/dfh_gap_cmd.sv
rtl/gap/dfh_gap_rel_queue.sv
rtl/gap/dfh_gap_rel.sv
rtl/gap/dfh_gap.sv
dv/gap/tb_dfh_gap.sv
dv/gap/dfh_gap_pick_check.sv
dv/gap/gap_pick_bind.sv
dv/formal/dfh_fifo_props.sv
dv/formal/fifo_bind.sv
dv/formal/gap_queue_bind.sv
dv/formal/dfh_gap_rel_queue_props.sv
dv/formal/dfh_gap_node_props.sv
dv/formal/gap_rel_queue_bind.sv
dv/formal/gap_node_bind.sv
