rtl/dfh_pkg.sv
rtl/common/dfh_ram_1r1w.sv
rtl/hdr/dfh_hdr_field.sv
rtl/hdr/dfh_hdr_extract.sv
rtl/hdr/dfh_hdr.sv
dv/hdr/tb_dfh_hdr.sv
