# FTQ block order, k-induction

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top ftq_order -D SYNTHESIS gsi_pkg.sv gsi_ftq.sv ftq.sv
prep -top ftq_order
memory_map
opt -full
splitcells
opt_clean

[files]
../../rtl/gsi_pkg.sv
../../rtl/gsi_ftq.sv
ftq.sv
