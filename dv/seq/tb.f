rtl/dfh_pkg.sv
rtl/common/dfh_ram_1r1w.sv
rtl/seq/dfh_seq_pkg.sv
rtl/seq/dfh_seq_compare.sv
rtl/seq/dfh_seq_view.sv
rtl/seq/dfh_seq_event.sv
rtl/seq/dfh_seq_admit.sv
rtl/seq/dfh_seq_result.sv
rtl/seq/dfh_seq_decide.sv
rtl/seq/dfh_seq_loop.sv
rtl/seq/dfh_seq_output.sv
rtl/seq/dfh_seq_read.sv
rtl/seq/dfh_seq_prep.sv
rtl/seq/dfh_seq_write.sv
rtl/seq/dfh_seq.sv
dv/seq/tb_dfh_seq.sv
dv/formal/dfh_seq_quota_props.sv
dv/formal/seq_quota_bind.sv
