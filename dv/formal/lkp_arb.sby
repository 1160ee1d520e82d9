[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top dfh_lkp_arb_wrap dfh_pkg.sv dfh_ram_1r1w.sv dfh_lkp_pkg.sv dfh_lkp_engine.sv dfh_lkp.sv dfh_lkp_arb_props.sv lkp_arb_bind.sv dfh_lkp_arb_wrap.sv
prep -top dfh_lkp_arb_wrap

[files]
../../rtl/dfh_pkg.sv
../../rtl/common/dfh_ram_1r1w.sv
../../rtl/lkp/dfh_lkp_pkg.sv
../../rtl/lkp/dfh_lkp_engine.sv
../../rtl/lkp/dfh_lkp.sv
dfh_lkp_arb_props.sv
lkp_arb_bind.sv
dfh_lkp_arb_wrap.sv
