# Scrubber write-back after another write of its row and requests in replay, unbounded

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top scrub_writeback -D SYNTHESIS gsi_pkg.sv gsi_ecc_pkg.sv gsi_scrub.sv scrub_writeback.sv
prep -top scrub_writeback
memory_map
opt -full
splitcells
opt_clean

[files]
../../rtl/gsi_pkg.sv
../../rtl/gsi_ecc_pkg.sv
../../rtl/gsi_scrub.sv
scrub_writeback.sv
