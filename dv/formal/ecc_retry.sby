# ECC retry on the fetch side, bounded: a retried bundle is handed on exactly three cycles after
# its retry and is not retried again once its rows have entries. No row write meets the packets,
# so no word is stale.

[options]
mode bmc
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang --top ecc_retry_bound -D SYNTHESIS gsi_pkg.sv gsi_ecc_pkg.sv gsi_lpred_pkg.sv gsi_predecode.sv gsi_aligner.sv gsi_fetch_ecc.sv ecc_retry.sv
prep -top ecc_retry_bound
memory_map
opt -full
splitcells
opt_clean

[files]
../../rtl/gsi_pkg.sv
../../rtl/gsi_ecc_pkg.sv
../../rtl/gsi_lpred_pkg.sv
../../rtl/gsi_predecode.sv
../../rtl/gsi_aligner.sv
../../rtl/gsi_fetch_ecc.sv
ecc_retry.sv
