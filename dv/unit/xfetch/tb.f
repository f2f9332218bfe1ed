../../../rtl/gsi_pkg.sv
../../../rtl/gsi_ecc_pkg.sv
../../model/gsi_model_pkg.sv
../../../rtl/gsi_sync.sv
../../../rtl/gsi_keystream.sv
../../../rtl/gsi_xfetch.sv
../../../rtl/gsi_qchannel.sv
tb_xfetch.sv
