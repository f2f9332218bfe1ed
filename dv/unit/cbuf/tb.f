../../../rtl/gsi_pkg.sv
../../../rtl/gsi_ecc_pkg.sv
../../../rtl/gsi_correction_buffer.sv
tb_cbuf.sv
