# Correction buffer ownership and entry data, k-induction
# The property-directed engine did not close within ten minutes on the full row width, so this job
# proves the same properties by induction.

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top ecc_cbuf -D SYNTHESIS gsi_pkg.sv gsi_ecc_pkg.sv gsi_correction_buffer.sv ecc_cbuf.sv
prep -top ecc_cbuf
memory_map
opt -full
splitcells
opt_clean

[files]
../../rtl/gsi_pkg.sv
../../rtl/gsi_ecc_pkg.sv
../../rtl/gsi_correction_buffer.sv
ecc_cbuf.sv
