../../../rtl/gsi_pkg.sv
../../../rtl/gsi_ecc_pkg.sv
../../../rtl/gsi_lpred_pkg.sv
../../../rtl/gsi_predecode.sv
../../../rtl/gsi_aligner.sv
../../../rtl/gsi_ftq.sv
../../../rtl/gsi_fetch_ecc.sv
../../../rtl/gsi_correction_buffer.sv
../../../rtl/gsi_fetch.sv
tb_aligner.sv
