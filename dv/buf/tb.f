rtl/dfh_pkg.sv
rtl/common/dfh_ram_1r1w.sv
rtl/common/dfh_clk_gate.sv
rtl/buf/dfh_buf_pkg.sv
rtl/buf/dfh_buf_fifo.sv
rtl/buf/dfh_buf_alloc.sv
rtl/buf/dfh_buf_enq.sv
rtl/buf/dfh_buf_deq.sv
rtl/buf/dfh_buf.sv
dv/buf/tb_dfh_buf.sv
dv/formal/dfh_fifo_props.sv
dv/formal/dfh_buf_cells_props.sv
dv/formal/dfh_buf_fifo_count_props.sv
dv/formal/buf_cells_bind.sv
dv/formal/buf_fifo_bind.sv
