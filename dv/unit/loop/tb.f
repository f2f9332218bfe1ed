../../../rtl/gsi_pkg.sv
../../../rtl/gsi_ecc_pkg.sv
../../../rtl/gsi_loop_pkg.sv
../../../rtl/gsi_ram_sp.sv
../../../rtl/gsi_decomp.sv
../../../rtl/gsi_inflight.sv
../../../rtl/gsi_loop_stack.sv
../../../rtl/gsi_loop_capture.sv
../../../rtl/gsi_loop_replay.sv
../../../rtl/gsi_loop_wake.sv
../../../rtl/gsi_loop.sv
tb_loop.sv
