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
