../../../rtl/gsi_pkg.sv
../../../rtl/gsi_ram_sp.sv
../../../rtl/gsi_icache.sv
tb_icache.sv
