[tasks]
depth1
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth1: read_slang -D SYNTHESIS -G DEPTH=1 --top dfh_fifo_wrap dfh_fifo.sv dfh_fifo_props.sv fifo_bind.sv dfh_fifo_wrap.sv
depth3: read_slang -D SYNTHESIS -G DEPTH=3 --top dfh_fifo_wrap dfh_fifo.sv dfh_fifo_props.sv fifo_bind.sv dfh_fifo_wrap.sv
depth4: read_slang -D SYNTHESIS -G DEPTH=4 --top dfh_fifo_wrap dfh_fifo.sv dfh_fifo_props.sv fifo_bind.sv dfh_fifo_wrap.sv
prep -top dfh_fifo_wrap

[files]
../../rtl/common/dfh_fifo.sv
dfh_fifo_props.sv
fifo_bind.sv
dfh_fifo_wrap.sv
