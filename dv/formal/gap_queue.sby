[tasks]
stored
bypass

[options]
mode prove

[engines]
abc pdr

[script]
stored: read_slang -D SYNTHESIS -G DEPTH=4 -G BYPASS=0 --top dfh_gap_queue_wrap dfh_ram_1r1w.sv dfh_fifo.sv dfh_gap_queue.sv dfh_fifo_props.sv gap_queue_bind.sv dfh_gap_queue_wrap.sv
bypass: read_slang -D SYNTHESIS -G DEPTH=4 -G BYPASS=1 --top dfh_gap_queue_wrap dfh_ram_1r1w.sv dfh_fifo.sv dfh_gap_queue.sv dfh_fifo_props.sv gap_queue_bind.sv dfh_gap_queue_wrap.sv
prep -top dfh_gap_queue_wrap

[files]
../../rtl/common/dfh_ram_1r1w.sv
../../rtl/common/dfh_fifo.sv
../../rtl/gap/dfh_gap_queue.sv
dfh_fifo_props.sv
gap_queue_bind.sv
dfh_gap_queue_wrap.sv
