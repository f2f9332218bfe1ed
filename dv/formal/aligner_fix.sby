# Aligner hand-on order across corrections, bounded

[options]
mode bmc
depth 7

[engines]
smtbmc bitwuzla

[script]
read_slang --top aligner_order -G CORRECTIONS=1 -D SYNTHESIS gsi_pkg.sv gsi_lpred_pkg.sv gsi_predecode.sv gsi_aligner.sv aligner.sv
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
