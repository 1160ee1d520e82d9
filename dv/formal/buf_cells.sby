[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top dfh_buf_cells_wrap dfh_pkg.sv dfh_ram_1r1w.sv dfh_buf_pkg.sv dfh_buf_fifo.sv dfh_buf_alloc.sv dfh_buf_cells_props.sv dfh_buf_fifo_count_props.sv buf_cells_bind.sv dfh_buf_cells_wrap.sv
prep -top dfh_buf_cells_wrap
flatten
cutpoint t:$mem_v2

[files]
../../rtl/dfh_pkg.sv
../../rtl/common/dfh_ram_1r1w.sv
../../rtl/buf/dfh_buf_pkg.sv
../../rtl/buf/dfh_buf_fifo.sv
../../rtl/buf/dfh_buf_alloc.sv
dfh_buf_cells_props.sv
dfh_buf_fifo_count_props.sv
buf_cells_bind.sv
dfh_buf_cells_wrap.sv
