# Row versions of correction-buffer entries and write-backs against row writes, k-induction

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top ecc_version -D SYNTHESIS gsi_pkg.sv gsi_ecc_pkg.sv gsi_fetch_ecc.sv gsi_correction_buffer.sv ecc_version.sv
prep -top ecc_version
memory_map
opt -full
splitcells
opt_clean

[files]
../../rtl/gsi_pkg.sv
../../rtl/gsi_ecc_pkg.sv
../../rtl/gsi_fetch_ecc.sv
../../rtl/gsi_correction_buffer.sv
ecc_version.sv
