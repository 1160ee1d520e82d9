rtl/dfh_pkg.sv
rtl/common/dfh_ram_1r1w.sv
rtl/lkp/dfh_lkp_pkg.sv
rtl/lkp/dfh_lkp_engine.sv
rtl/lkp/dfh_lkp.sv
dv/lkp/tb_dfh_lkp.sv
dv/formal/dfh_lkp_arb_props.sv
dv/formal/lkp_arb_bind.sv
