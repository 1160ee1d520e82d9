[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL --top dfh_buf_alloc_wrap dfh_pkg.sv dfh_ram_1r1w.sv dfh_buf_pkg.sv dfh_buf_fifo.sv dfh_buf_alloc.sv buf_alloc_wrap.sv
prep -top dfh_buf_alloc_wrap
flatten
memory_map

[files]
../../rtl/dfh_pkg.sv
../../rtl/common/dfh_ram_1r1w.sv
../../rtl/buf/dfh_buf_pkg.sv
../../rtl/buf/dfh_buf_fifo.sv
../../rtl/buf/dfh_buf_alloc.sv
buf_alloc_wrap.sv
