../../../rtl/gsi_pkg.sv
../../../rtl/gsi_ram_sp.sv
../../../rtl/gsi_ram_1r1w.sv
../../../rtl/gsi_tcm.sv
tb_tcm.sv
