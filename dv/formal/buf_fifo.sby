[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D BUF_FIFO -G DEPTH=4 --top dfh_fifo_wrap dfh_ram_1r1w.sv dfh_buf_fifo.sv dfh_fifo_props.sv buf_fifo_bind.sv dfh_fifo_wrap.sv
prep -top dfh_fifo_wrap

[files]
../../rtl/common/dfh_ram_1r1w.sv
../../rtl/buf/dfh_buf_fifo.sv
dfh_fifo_props.sv
buf_fifo_bind.sv
dfh_fifo_wrap.sv
