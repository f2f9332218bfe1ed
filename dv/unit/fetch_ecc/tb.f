../../../rtl/gsi_pkg.sv
../../../rtl/gsi_ecc_pkg.sv
../../../rtl/gsi_fetch_ecc.sv
tb_fetch_ecc.sv
