# TCM loader progress against fetch, unbounded

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top tcm_loader -D SYNTHESIS gsi_pkg.sv gsi_ecc_pkg.sv gsi_ram_ecc.sv gsi_ram_1r1w.sv gsi_tcm_loader.sv gsi_tcm.sv tcm_loader.sv
prep -top tcm_loader
memory_map
opt -full
splitcells
opt_clean

[files]
../../rtl/gsi_pkg.sv
../../rtl/gsi_ecc_pkg.sv
../../rtl/gsi_ram_ecc.sv
../../rtl/gsi_ram_1r1w.sv
../../rtl/gsi_tcm_loader.sv
../../rtl/gsi_tcm.sv
tcm_loader.sv
