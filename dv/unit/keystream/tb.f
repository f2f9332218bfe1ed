../../../rtl/gsi_pkg.sv
../../../rtl/gsi_ecc_pkg.sv
../../model/gsi_model_pkg.sv
../../../rtl/gsi_keystream.sv
tb_keystream.sv
