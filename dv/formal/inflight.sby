# In-flight queue order, k-induction

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang --top inflight_order -D SYNTHESIS gsi_pkg.sv gsi_inflight.sv inflight.sv
prep -top inflight_order
memory_map
opt -full
splitcells
opt_clean

[files]
../../rtl/gsi_pkg.sv
../../rtl/gsi_inflight.sv
inflight.sv
