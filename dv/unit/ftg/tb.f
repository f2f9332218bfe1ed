../../../rtl/gsi_pkg.sv
../../../rtl/gsi_ecc_pkg.sv
../../../rtl/gsi_lpred_pkg.sv
../../../rtl/gsi_btb.sv
../../../rtl/gsi_gshare.sv
../../../rtl/gsi_lpred.sv
../../../rtl/gsi_ras.sv
../../../rtl/gsi_ftg_region.sv
../../../rtl/gsi_ftg_park.sv
../../../rtl/gsi_ftg.sv
../../../rtl/gsi_predecode.sv
../../../rtl/gsi_inflight.sv
tb_ftg.sv
