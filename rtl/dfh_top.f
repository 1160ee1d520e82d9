rtl/dfh_pkg.sv
rtl/common/dfh_ram_1r1w.sv
rtl/common/dfh_ram_1p.sv
rtl/common/dfh_fifo.sv
rtl/common/dfh_clk_gate.sv
rtl/rx/dfh_rx.sv
rtl/lkp/dfh_lkp.sv
rtl/hdr/dfh_hdr.sv
rtl/seq/dfh_seq.sv
rtl/out/dfh_out.sv
rtl/dma/dfh_dma.sv
rtl/csr/dfh_csr.sv
rtl/dfh_top.sv
