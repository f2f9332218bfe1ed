../../../rtl/gsi_pkg.sv
../../../rtl/gsi_ram_sp.sv
../../../rtl/gsi_icache.sv
../../../rtl/gsi_prefetch.sv
tb_icache.sv
