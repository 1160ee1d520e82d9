rtl/dfh_pkg.sv
rtl/common/dfh_ram_1r1w.sv
rtl/common/dfh_fifo.sv
rtl/common/dfh_clk_gate.sv
rtl/common/dfh_group_gate.sv
rtl/out/dfh_out_pkg.sv
rtl/out/dfh_out_queue.sv
rtl/out/dfh_out_sched.sv
rtl/out/dfh_out_track.sv
rtl/out/dfh_out_stage.sv
rtl/out/dfh_out_relrow.sv
rtl/out/dfh_out_trim.sv
rtl/out/dfh_out_rows.sv
rtl/out/dfh_out_walk.sv
rtl/out/dfh_out_emit.sv
rtl/out/dfh_out.sv
dv/out/tb_dfh_out.sv
dv/formal/dfh_fifo_props.sv
dv/formal/fifo_bind.sv
