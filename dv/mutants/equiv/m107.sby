[tasks]
unit
reader

[options]
unit: mode prove
unit: depth 1
reader: mode bmc
reader: depth 1
reader: skip_prep on

[engines]
smtbmc bitwuzla

[script]
unit: read_slang -D SYNTHESIS --top m107_miter dfh_pkg.sv dfh_seq_pkg.sv m107_pkg.sv ram_cut.sv decide_cut.sv dfh_seq_compare.sv dfh_seq_view.sv dfh_seq_read.sv dfh_seq_prep.sv dfh_seq_write.sv dfh_seq_loop.sv dfh_seq_output.sv dfh_seq.sv dfh_seq_prep_gate.sv dfh_seq_gate.sv m107_miter.sv
unit: hierarchy -top m107_miter
reader: read_slang -D SYNTHESIS --top m107_reader dfh_pkg.sv dfh_seq_pkg.sv m107_pkg.sv dfh_seq_view.sv dfh_seq_event.sv dfh_seq_admit.sv dfh_seq_result.sv dfh_seq_decide.sv m107_reader.sv
reader: hierarchy -top m107_reader
# out-of-range reads give zeros, alike in every copy
setundef -zero
# The reader holds no state, so one step covers every input. The usual preparation does
# not fit in memory for two decisions, and only these two of its steps are needed.
reader: select -assert-none t:$*ff* t:$*dff* t:$*dlatch* t:$mem*
reader: async2sync
reader: opt_clean

[files]
dfh_pkg.sv
dfh_seq_pkg.sv
dfh_seq_compare.sv
dfh_seq_view.sv
dfh_seq_event.sv
dfh_seq_admit.sv
dfh_seq_result.sv
dfh_seq_decide.sv
dfh_seq_loop.sv
dfh_seq_output.sv
dfh_seq_read.sv
dfh_seq_prep.sv
dfh_seq_write.sv
dfh_seq.sv
dfh_seq_prep_gate.sv
dfh_seq_gate.sv
m107_pkg.sv
ram_cut.sv
decide_cut.sv
m107_miter.sv
m107_reader.sv
