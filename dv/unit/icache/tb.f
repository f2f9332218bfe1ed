../../../rtl/gsi_pkg.sv
../../../rtl/gsi_ecc_pkg.sv
../../../rtl/gsi_ram_sp.sv
../../../rtl/gsi_ram_ecc.sv
../../../rtl/gsi_icache_lookup.sv
../../../rtl/gsi_icache_fill.sv
../../../rtl/gsi_icache_writer.sv
../../../rtl/gsi_icache.sv
../../../rtl/gsi_prefetch.sv
tb_icache.sv
