# Aligner hand-on order, bounded

[options]
mode bmc
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang --top aligner_order -D SYNTHESIS gsi_pkg.sv gsi_lpred_pkg.sv gsi_predecode.sv gsi_aligner.sv aligner.sv
prep -top aligner_order
memory_map
opt -full
splitcells
opt_clean

[files]
../../rtl/gsi_pkg.sv
../../rtl/gsi_lpred_pkg.sv
../../rtl/gsi_predecode.sv
../../rtl/gsi_aligner.sv
aligner.sv
