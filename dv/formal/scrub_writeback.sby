# Scrubber write-back after another write of its row, its data, and requests in replay, k-induction
# The property-directed engine did not close with the write-back data check within five minutes,
# so this job proves by induction.

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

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
