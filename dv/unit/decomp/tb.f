../../../rtl/gsi_pkg.sv
../../../rtl/gsi_ecc_pkg.sv
../../../rtl/gsi_regs.sv
../../../rtl/gsi_decomp.sv
tb_decomp.sv
