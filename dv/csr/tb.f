rtl/dfh_pkg.sv
rtl/common/dfh_ram_1r1w.sv
rtl/common/dfh_fifo.sv
rtl/common/dfh_clk_gate.sv
rtl/csr/dfh_csr_pkg.sv
rtl/csr/dfh_csr_chan_cnt.sv
rtl/csr/dfh_csr_port_cnt.sv
rtl/csr/dfh_csr_rings.sv
rtl/csr/dfh_csr_global.sv
rtl/csr/dfh_csr_bridge.sv
rtl/csr/dfh_csr_engine.sv
rtl/csr/dfh_csr.sv
dv/csr/tb_dfh_csr.sv
