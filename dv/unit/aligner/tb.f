../../../rtl/gsi_pkg.sv
../../../rtl/gsi_lpred_pkg.sv
../../../rtl/gsi_predecode.sv
../../../rtl/gsi_aligner.sv
../../../rtl/gsi_ftq.sv
../../../rtl/gsi_fetch.sv
tb_aligner.sv
