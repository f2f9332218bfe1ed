../../../rtl/gsi_pkg.sv
../../../rtl/gsi_ecc_pkg.sv
../../../rtl/gsi_ram_ecc.sv
../../../rtl/gsi_ram_1r1w.sv
../../../rtl/gsi_tcm_loader.sv
../../../rtl/gsi_tcm.sv
tb_tcm.sv
