../../../rtl/gsi_pkg.sv
../../../rtl/gsi_ecc_pkg.sv
../../../rtl/gsi_lpred_pkg.sv
../../../rtl/gsi_predecode.sv
tb_predecode.sv
